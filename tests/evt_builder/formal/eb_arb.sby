# Grant rule of the capture registers and the age-matrix arbiter from any
# state with no assumption, and the matrix's recovery, at the full 16
# channels and at 5 (a round robin that wraps at a non-power of two), with
# and without TMR. Run from the repository root.

[tasks]
ch16_tmr1
ch16_tmr0
ch5_tmr1
ch5_tmr0

[options]
mode prove
depth 8
timeout 100

[engines]
smtbmc yices

[script]
ch16_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_arb.sv --top eb_formal_arb -G NUM_CH=16 -G TMR_CTRL=1
ch16_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_arb.sv --top eb_formal_arb -G NUM_CH=16 -G TMR_CTRL=0
ch5_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_arb.sv --top eb_formal_arb -G NUM_CH=5 -G TMR_CTRL=1
ch5_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_arb.sv --top eb_formal_arb -G NUM_CH=5 -G TMR_CTRL=0
prep -top eb_formal_arb

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_arb.sv
