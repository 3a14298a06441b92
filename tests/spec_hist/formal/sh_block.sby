# No accumulation access to the readout bank in spec_hist (see its
# specification, "Periods and bank roles" and "Formal proofs"): in READOUT
# the accumulation path neither reads nor writes the readout bank, whose write
# pins carry only the read-and-clear. Reduced sizes, stated in the harness:
# VALUE_W 4, NUM_BINS 8, BIN_COUNT_W 8, with and without TMR; the count
# properties of the same harness are proved by sh_count.sby. Run from the
# repository root.

[tasks]
tmr0
tmr1

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/spec_hist/spec_hist.f sh_formal_block.sv --top sh_formal_block -G TMR_CTRL=0
tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/spec_hist/spec_hist.f sh_formal_block.sv --top sh_formal_block -G TMR_CTRL=1
prep -top sh_formal_block
chformal -assert -remove sh_formal_block/a_watched_* sh_formal_block/h_*

[files]
rtl rtl
tests/spec_hist/formal/sh_formal_block.sv
