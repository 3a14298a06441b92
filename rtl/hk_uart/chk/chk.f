# hk_uart bound checkers, after the design files of rtl/hk_uart/hk_uart.f
