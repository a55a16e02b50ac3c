rtl/quantizer/scn_quantizer_chk.sv
