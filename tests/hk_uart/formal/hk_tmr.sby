# Single upsets in the TMR registers of hk_uart: the script inserts an
# inverter, selected by the harness input upset_sel, on every replica bit of
# every ns_tmr_reg of the upset instance (one bit in any cycle), at a reduced
# size (one housekeeping word, one pulse input, a 2-bit counter, a 4-bit
# period) without and with parity and two stop bits. The script stops unless
# it inserted one inverter per replica bit: three times the bits of the TMR
# registers (period 4, framer state 2 + 4, frame counter 16, bit clock 40,
# transmitter 9 + 4 or 10 + 4). Run from the repository root.

[tasks]
plain
parity

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc bitwuzla

[script]
plain: read_slang --max-constexpr-steps 4000000 -f rtl/hk_uart/hk_uart.f hk_formal_tmr.sv --top hk_formal_tmr -G NUM_HK=1 -G NUM_PULSE=1 -G CNT_W=2 -G PERIOD_W=4 -G PARITY=0 -G STOP_BITS=1 -G UPSET_W=8
parity: read_slang --max-constexpr-steps 4000000 -f rtl/hk_uart/hk_uart.f hk_formal_tmr.sv --top hk_formal_tmr -G NUM_HK=1 -G NUM_PULSE=1 -G CNT_W=2 -G PERIOD_W=4 -G PARITY=2 -G STOP_BITS=2 -G UPSET_W=8
prep -top hk_formal_tmr
flatten
mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 8 1 -o upset_bits.ys c:*u_upset*replica_q*
script upset_bits.ys
plain: select -assert-count 237 w:upset_sel %co1 t:$eq %i
parity: select -assert-count 240 w:upset_sel %co1 t:$eq %i

[files]
rtl rtl
tests/hk_uart/formal/hk_formal_tmr.sv
