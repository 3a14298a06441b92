# hk_uart's line and pulse properties: the line idle high outside a frame,
# and no pulse lost or counted twice, at the defaults with TMR and at a
# reduced size (one housekeeping word, two pulse inputs, a 2-bit pulse
# counter so that saturation lies within the base case, a 4-bit period) with
# TMR, even parity and two stop bits, and without TMR with odd parity. Run
# from the repository root.

[tasks]
full_tmr1 full
small_tmr1 small
small_tmr0 small

[options]
mode prove
full: depth 4
small: depth 8
timeout 120

[engines]
smtbmc yices

[script]
full_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/hk_uart/hk_uart.f hk_formal_block.sv --top hk_formal_block -G NUM_HK=8 -G NUM_PULSE=8 -G CNT_W=16 -G PERIOD_W=32 -G PARITY=0 -G STOP_BITS=1 -G TMR_CTRL=1
small_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/hk_uart/hk_uart.f hk_formal_block.sv --top hk_formal_block -G NUM_HK=1 -G NUM_PULSE=2 -G CNT_W=2 -G PERIOD_W=4 -G PARITY=1 -G STOP_BITS=2 -G TMR_CTRL=1
small_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/hk_uart/hk_uart.f hk_formal_block.sv --top hk_formal_block -G NUM_HK=1 -G NUM_PULSE=2 -G CNT_W=2 -G PERIOD_W=4 -G PARITY=2 -G STOP_BITS=1 -G TMR_CTRL=0
prep -top hk_formal_block

[files]
rtl rtl
tests/hk_uart/formal/hk_formal_block.sv
