# Single upsets in the TMR registers of cfg_bank: the script inserts an
# inverter, selected by the harness input upset_sel, on every replica bit of
# every ns_tmr_reg of the upset instance (one bit in any cycle), at three
# registers with tables of the proof's own. No output but the upset reports
# changes, and each disagreement sets its sticky bit at the next edge. The
# script stops unless it inserted one inverter per replica bit: three times
# the 32 bits of each of the two stored configuration registers, the lock
# and the interrupt enable. Run from the repository root.

[tasks]
small

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang --max-constexpr-steps 4000000 -f rtl/cfg_bank/cfg_bank.f cb_formal_tmr.sv --top cb_formal_tmr -G NUM_REGS=3 -G NUM_STATUS=1 -G ADDR_W=9 -G COUNT_W=2 -G RESET_VALUES=96'h2468ace0_13579bdf_deadbeef -G WRITABLE_MASKS=96'h00ff00ff_00000000_ffffffff -G UPSET_W=8
prep -top cb_formal_tmr
flatten
mutate -list 1000000 -mode inv -port Q -ctrl upset_sel 8 1 -o upset_bits.ys c:*u_upset.*replica_q*
script upset_bits.ys
select -assert-count 198 w:upset_sel %co1 t:$eq %i

[files]
rtl rtl
tests/cfg_bank/formal/cb_formal_tmr.sv
