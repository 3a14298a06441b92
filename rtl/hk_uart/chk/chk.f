# hk_uart bound checkers, after the design files of rtl/hk_uart/hk_uart.f
rtl/hk_uart/chk/hk_top_chk.sv
rtl/hk_uart/chk/hk_start_chk.sv
rtl/hk_uart/chk/hk_pulse_chk.sv
rtl/hk_uart/chk/hk_framer_chk.sv
rtl/hk_uart/chk/hk_baud_chk.sv
rtl/hk_uart/chk/hk_tx_chk.sv
