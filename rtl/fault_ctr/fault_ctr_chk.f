rtl/fault_ctr/scn_fault_ctr_count_chk.sv
rtl/fault_ctr/scn_fault_ctr_chk.sv
