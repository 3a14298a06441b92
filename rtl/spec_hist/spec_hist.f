# spec_hist design files, packages before their users. The Hsiao code comes
# from nibble_scrub's encoder, decoder and package; TMR from rtl/common.
rtl/common/ns_tmr_pkg.sv
rtl/ns_pkg.sv
rtl/common/ns_majority.sv
rtl/common/ns_tmr_reg.sv
rtl/ns_hsiao_enc.sv
rtl/ns_hsiao_dec.sv
rtl/spec_hist/sh_pkg.sv
rtl/spec_hist/sh_bin_map.sv
rtl/spec_hist/sh_accum.sv
rtl/spec_hist/sh_err_report.sv
rtl/spec_hist/sh_bank_ctrl.sv
rtl/spec_hist/sh_period_cnt.sv
rtl/spec_hist/sh_readout.sv
rtl/spec_hist/sh_mem_port.sv
rtl/spec_hist/spec_hist.sv
