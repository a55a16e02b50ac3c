rtl/quantizer/scn_quantizer_chk.sv
rtl/quantizer/scn_quant_delay_chk.sv
