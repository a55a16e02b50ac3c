rtl/quantizer/scn_quant_delay.sv
rtl/quantizer/scn_quant_lane.sv
rtl/quantizer/scn_quant_prescale.sv
rtl/quantizer/scn_quant_wb.sv
rtl/quantizer/scn_quantizer.sv
