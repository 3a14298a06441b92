rtl/common/ns_tmr_pkg.sv
rtl/hk_uart/hk_pkg.sv
rtl/common/ns_majority.sv
rtl/common/ns_tmr_reg.sv
rtl/hk_uart/hk_start.sv
rtl/hk_uart/hk_snapshot.sv
rtl/hk_uart/hk_pulse_cnt.sv
rtl/hk_uart/hk_crc16.sv
rtl/hk_uart/hk_framer.sv
rtl/hk_uart/hk_baud.sv
rtl/hk_uart/hk_uart_tx.sv
rtl/hk_uart/hk_uart.sv
