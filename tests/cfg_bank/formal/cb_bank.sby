# Writes within mask and lanes, no register changed by an access answered
# with PSLVERR, and the lock's key rule, at the defaults and at three
# registers with tables of the proof's own (a register with no writable bit,
# a sparse mask), each with and without TMR. Run from the repository root.

[tasks]
full_tmr1
full_tmr0
small_tmr1
small_tmr0

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
full_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/cfg_bank/cfg_bank.f cb_formal_bank.sv --top cb_formal_bank -G NUM_REGS=16 -G NUM_STATUS=4 -G ADDR_W=12 -G COUNT_W=16 -G TMR_CTRL=1
full_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/cfg_bank/cfg_bank.f cb_formal_bank.sv --top cb_formal_bank -G NUM_REGS=16 -G NUM_STATUS=4 -G ADDR_W=12 -G COUNT_W=16 -G TMR_CTRL=0
small_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/cfg_bank/cfg_bank.f cb_formal_bank.sv --top cb_formal_bank -G NUM_REGS=3 -G NUM_STATUS=1 -G ADDR_W=9 -G COUNT_W=2 -G RESET_VALUES=96'h2468ace0_13579bdf_deadbeef -G WRITABLE_MASKS=96'h00ff00ff_00000000_ffffffff -G TMR_CTRL=1
small_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/cfg_bank/cfg_bank.f cb_formal_bank.sv --top cb_formal_bank -G NUM_REGS=3 -G NUM_STATUS=1 -G ADDR_W=9 -G COUNT_W=2 -G RESET_VALUES=96'h2468ace0_13579bdf_deadbeef -G WRITABLE_MASKS=96'h00ff00ff_00000000_ffffffff -G TMR_CTRL=0
prep -top cb_formal_bank

[files]
rtl rtl
tests/cfg_bank/formal/cb_formal_bank.sv
