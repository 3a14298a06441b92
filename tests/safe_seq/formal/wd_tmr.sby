# Single upsets in the TMR registers of safe_seq (see its specification,
# "Triple modular redundancy"): the script inserts an inverter, selected by
# the harness input upset_sel, on every replica bit of every ns_tmr_reg of
# the upset instance (one bit in any cycle), at a reduced parameter set
# (PRESCALE 3, TIME_W 3, two fault inputs, REPEAT_LIMIT 2, COUNT_W 3) and
# at PRESCALE 1, which has no prescaler register. The script stops unless
# it inserted one inverter per replica bit: three times the bits of the TMR
# registers (40 bits, 38 at PRESCALE 1). Run from the repository root.

[tasks]
p3
p1

[options]
mode prove
depth 3
timeout 120

[engines]
smtbmc bitwuzla

[script]
p3: read_slang --max-constexpr-steps 4000000 -f rtl/safe_seq/safe_seq.f wd_formal_tmr.sv --top wd_formal_tmr -G PRESCALE=3 -G UPSET_W=7
p1: read_slang --max-constexpr-steps 4000000 -f rtl/safe_seq/safe_seq.f wd_formal_tmr.sv --top wd_formal_tmr -G PRESCALE=1 -G UPSET_W=7
prep -top wd_formal_tmr
flatten
mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 7 1 -o upset_bits.ys c:*u_upset*replica_q*
script upset_bits.ys
p3: select -assert-count 120 w:upset_sel %co1 t:$eq %i
p1: select -assert-count 114 w:upset_sel %co1 t:$eq %i

[files]
rtl rtl
tests/safe_seq/formal/wd_formal_tmr.sv
