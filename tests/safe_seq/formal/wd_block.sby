# Control properties of safe_seq (see its specification, "Assertions"): high
# voltage only in RUN and WARN, readout off only after the ramp-down time,
# the controller reset in ENTRY_RESET, LATCHED and cycle 0 after reset and for
# exactly the reset time, SAFE left only after a correct exit. Reduced sizes, stated in the
# harness parameters: PRESCALE 3 (and 1, no prescaler flop), TIME_W 3, two
# fault inputs, REPEAT_LIMIT 2, COUNT_W 3, with and without TMR (with it, a
# helper proves that the replicas agree, as nothing upsets them here). The depth
# covers the longest step, 22 cycles. Run from the repository root.

[tasks]
p3_tmr0
p3_tmr1
p1_tmr0

[options]
mode prove
depth 26
timeout 120

[engines]
abc pdr

[script]
p3_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/safe_seq/safe_seq.f wd_formal_block.sv --top wd_formal_block -G PRESCALE=3 -G TMR_CTRL=0
p3_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/safe_seq/safe_seq.f wd_formal_block.sv --top wd_formal_block -G PRESCALE=3 -G TMR_CTRL=1
p1_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/safe_seq/safe_seq.f wd_formal_block.sv --top wd_formal_block -G PRESCALE=1 -G TMR_CTRL=0
prep -top wd_formal_block

[files]
rtl rtl
tests/safe_seq/formal/wd_formal_block.sv
