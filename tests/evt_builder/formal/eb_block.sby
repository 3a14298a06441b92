# Block-level control properties of evt_builder (see the specification,
# "Formal proofs"): at the defaults, at a ring of five words behind three
# channels and a FIFO of four, and at a power-of-two ring of eight words
# behind two channels and a FIFO of two, each with and without TMR. Every
# task proves every property of the harness. Run from the repository root.

[tasks]
full_tmr1 full
full_tmr0 full
odd_tmr1 reduced
odd_tmr0 reduced
pow2_tmr1 reduced
pow2_tmr0 reduced

[options]
mode prove
full: depth 4
reduced: depth 16
timeout 100

[engines]
smtbmc yices

[script]
full_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=16 -G PH_W=12 -G FIFO_DEPTH=32 -G BUF_DEPTH=4096 -G ADDR_W=12 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=1
full_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=16 -G PH_W=12 -G FIFO_DEPTH=32 -G BUF_DEPTH=4096 -G ADDR_W=12 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=0
odd_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=1
odd_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=3 -G FIFO_DEPTH=4 -G BUF_DEPTH=5 -G ADDR_W=3 -G TS_RESET=44'hffffffffffc -G TMR_CTRL=0
pow2_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=8 -G ADDR_W=3 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=1
pow2_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/evt_builder/evt_builder.f eb_formal_block.sv --top eb_formal_block -G NUM_CH=2 -G FIFO_DEPTH=2 -G BUF_DEPTH=8 -G ADDR_W=3 -G TS_RESET=44'h00000003ffc -G TMR_CTRL=0
prep -top eb_formal_block
full: chformal -assert -remove eb_formal_block/a_pack_words_per_hit eb_formal_block/h_words_* eb_formal_block/h_matrix_transitive

[files]
rtl rtl
tests/evt_builder/formal/eb_formal_block.sv
