rtl/common/ns_tmr_pkg.sv
rtl/hk_uart/hk_pkg.sv
rtl/common/ns_majority.sv
rtl/common/ns_tmr_reg.sv
