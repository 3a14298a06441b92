rtl/common/ns_tmr_pkg.sv
rtl/safe_seq/wd_pkg.sv
rtl/common/ns_majority.sv
rtl/common/ns_tmr_reg.sv
rtl/safe_seq/wd_prescaler.sv
rtl/safe_seq/wd_window.sv
rtl/safe_seq/wd_fault_in.sv
rtl/safe_seq/wd_seq.sv
rtl/safe_seq/wd_cause.sv
rtl/safe_seq/safe_seq.sv
