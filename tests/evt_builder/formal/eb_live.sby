# Drain bound of evt_builder's capture registers while the readout keeps up
# and grants come within a grant period, at reduced sizes with and without
# TMR (see the specification, "Formal proofs"). The induction depth exceeds
# the bound. Run from the repository root.

[tasks]
tmr1
tmr0

[options]
mode prove
depth 24
timeout 100

[engines]
smtbmc yices

[script]
tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_live.sv --top eb_formal_live -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=5 -G ADDR_W=3 -G GRANT_PERIOD=2 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=1
tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_live.sv --top eb_formal_live -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=5 -G ADDR_W=3 -G GRANT_PERIOD=2 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=0
prep -top eb_formal_live

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_live.sv
