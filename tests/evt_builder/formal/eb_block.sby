# Block-level control properties of evt_builder at reduced sizes (see the
# specification, "Formal proofs"): a ring of five words behind three
# channels and a FIFO of four, and a power-of-two ring of eight words behind
# two channels and a FIFO of two, each with and without TMR. Every task
# proves every property of the harness. Run from the repository root.

[tasks]
odd_tmr1 odd tmr1
odd_tmr0 odd tmr0
pow2_tmr1 pow2 tmr1
pow2_tmr0 pow2 tmr0

[options]
mode prove
depth 16
timeout 100

[engines]
smtbmc yices

[script]
odd_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=1
odd_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=0
pow2_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=8 -G ADDR_W=3 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=1
pow2_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=8 -G ADDR_W=3 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=0
prep -top eb_formal_block

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_block.sv
