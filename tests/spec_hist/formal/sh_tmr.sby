# Single upsets in the TMR registers of spec_hist (see its specification,
# "Triple modular redundancy"): the script inserts an inverter, selected by
# the harness input upset_sel, on every replica bit of both ns_tmr_reg of the
# upset instance (one bit in any cycle), at VALUE_W 4, NUM_BINS 8,
# BIN_COUNT_W 8. It stops unless it inserted one inverter per replica bit:
# three times the 54 bits of the two TMR registers (162). Run from the
# repository root.

[tasks]
small

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang --max-constexpr-steps 4000000 -f rtl/spec_hist/spec_hist.f sh_formal_tmr.sv --top sh_formal_tmr -G UPSET_W=8
prep -top sh_formal_tmr
flatten
mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 8 1 -o upset_bits.ys c:*u_upset*replica_q*
script upset_bits.ys
select -assert-count 162 w:upset_sel %co1 t:$eq %i

[files]
rtl rtl
tests/spec_hist/formal/sh_formal_tmr.sv
