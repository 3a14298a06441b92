# Single upsets in the TMR registers of evt_builder: the script inserts an
# inverter, selected by the harness input upset_sel, on every replica bit of
# every ns_tmr_reg of the upset instance (one bit in any cycle), at two
# reduced parameter sets (see the specification, "Formal proofs"). The
# script stops unless it inserted one inverter per replica bit: three times
# the bits of the TMR registers. Run from the repository root.

[tasks]
odd
pow2

[options]
mode prove
depth 4
timeout 100

[engines]
smtbmc bitwuzla

[script]
odd: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_tmr.sv --top eb_formal_tmr -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G UPSET_W=10
pow2: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_tmr.sv --top eb_formal_tmr -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=8 -G ADDR_W=3 -G TS_RESET=44'h00000003ffc -G UPSET_W=10
prep -top eb_formal_tmr
flatten
mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 10 1 -o upset_bits.ys c:*u_upset*replica_q*
script upset_bits.ys
odd: select -assert-count 492 w:upset_sel %co1 t:$eq %i
pow2: select -assert-count 462 w:upset_sel %co1 t:$eq %i

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_tmr.sv
