# No count lost or doubled through spec_hist's hazard unit (see its
# specification, "Accumulation pipeline", "Hazard unit" and "Formal proofs"):
# every write of one watched bank and bin (free and constant) of a clean RAM
# model carries the count of its events at the acceptance of the token
# written, and every other write of it is a clear. k-induction with the
# harness's h_* helpers. Reduced sizes, stated in the harness: VALUE_W 4,
# NUM_BINS 8, BIN_COUNT_W 8, with and without TMR. Run from the repository root.

[tasks]
tmr0
tmr1

[options]
mode prove
depth 20
timeout 120

[engines]
smtbmc yices

[script]
tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/spec_hist/spec_hist.f sh_formal_block.sv --top sh_formal_block -G TMR_CTRL=0
tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/spec_hist/spec_hist.f sh_formal_block.sv --top sh_formal_block -G TMR_CTRL=1
prep -top sh_formal_block
chformal -assert -remove sh_formal_block/a_no_acc_* sh_formal_block/a_readout_bank_writes

[files]
rtl rtl
tests/spec_hist/formal/sh_formal_block.sv
