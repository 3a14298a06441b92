# Handshake rules, no result created or lost, and a watched radicand's turn,
# tag and exact result (see the specification, "Formal proofs"), at
# RADICAND_W 8 with one, two and four root bits per stage (four, two and one
# stages) and with FRAC_BITS 2 at two bits per stage. Run from the
# repository root.

[tasks]
w8_b1
w8_b2
w8_b4
w8_f2_b2

[options]
mode prove
depth 8
timeout 120

[engines]
smtbmc yices

[script]
w8_b1: read_slang --max-constexpr-steps 4000000 -f rtl/isqrt/isqrt.f sq_formal_block.sv --top sq_formal_block -G RADICAND_W=8 -G BITS_PER_CYCLE=1
w8_b2: read_slang --max-constexpr-steps 4000000 -f rtl/isqrt/isqrt.f sq_formal_block.sv --top sq_formal_block -G RADICAND_W=8 -G BITS_PER_CYCLE=2
w8_b4: read_slang --max-constexpr-steps 4000000 -f rtl/isqrt/isqrt.f sq_formal_block.sv --top sq_formal_block -G RADICAND_W=8 -G BITS_PER_CYCLE=4
w8_f2_b2: read_slang --max-constexpr-steps 4000000 -f rtl/isqrt/isqrt.f sq_formal_block.sv --top sq_formal_block -G RADICAND_W=8 -G FRAC_BITS=2 -G BITS_PER_CYCLE=2
prep -top sq_formal_block

[files]
rtl rtl
tests/isqrt/formal/sq_formal_block.sv
