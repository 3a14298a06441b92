# Single upsets in the TMR registers of evt_builder: the script inserts an
# inverter, selected by the harness input upset_sel, on every replica bit of
# every ns_tmr_reg of the upset instance (one bit in any cycle), at reduced
# sizes and at the defaults (see the specification, "Formal proofs"). Run
# from the repository root.

[tasks]
odd
full

[options]
mode prove
odd: depth 4
full: depth 4
timeout 100

[engines]
smtbmc yices

[script]
odd: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_tmr.sv --top eb_formal_tmr -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G UPSET_W=10
full: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_tmr.sv --top eb_formal_tmr -G NUM_CH=16 -G PH_W=12 -G FIFO_DEPTH=32 -G BUF_DEPTH=4096 -G ADDR_W=12 -G TS_RESET=44'hffffffffffc -G UPSET_W=12
prep -top eb_formal_tmr
flatten
odd: mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 10 1 -o upset_bits.ys c:*u_upset*replica_q*
full: mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 12 1 -o upset_bits.ys c:*u_upset*replica_q*
script upset_bits.ys

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_tmr.sv
