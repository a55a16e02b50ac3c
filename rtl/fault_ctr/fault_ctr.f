rtl/fault_ctr/scn_fault_ctr_count.sv
rtl/fault_ctr/scn_fault_ctr_rd.sv
rtl/fault_ctr/scn_fault_ctr.sv
