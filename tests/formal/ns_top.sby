# Block-level properties, one task per property group and parameter set, at
# reduced widths (see the specification, "Formal proofs"). Every task also
# proves the harness's helper invariants. Run from the repository root.

[tasks]
grant_fl4_tmr1 grant fl4_tmr1
grant_fl5_tmr1 grant fl5_tmr1
grant_fl4_tmr0 grant fl4_tmr0
grant_fl5_tmr0 grant fl5_tmr0
latency_fl4_tmr1 latency fl4_tmr1
latency_fl5_tmr1 latency fl5_tmr1
latency_fl4_tmr0 latency fl4_tmr0
latency_fl5_tmr0 latency fl5_tmr0
hazard_fl4_tmr1 hazard fl4_tmr1
hazard_fl5_tmr1 hazard fl5_tmr1
hazard_fl4_tmr0 hazard fl4_tmr0
hazard_fl5_tmr0 hazard fl5_tmr0
mem_fl4_tmr1 mem fl4_tmr1
mem_fl5_tmr1 mem fl5_tmr1
mem_fl4_tmr0 mem fl4_tmr0
mem_fl5_tmr0 mem fl5_tmr0
queue_fl4_tmr1 queue fl4_tmr1
queue_fl5_tmr1 queue fl5_tmr1
queue_fl4_tmr0 queue fl4_tmr0
queue_fl5_tmr0 queue fl5_tmr0
addr_fl4_tmr1 addr fl4_tmr1
addr_fl5_tmr1 addr fl5_tmr1
addr_fl4_tmr0 addr fl4_tmr0
addr_fl5_tmr0 addr fl5_tmr0
init_fl4_tmr1 init fl4_tmr1
init_fl5_tmr1 init fl5_tmr1
init_fl4_tmr0 init fl4_tmr0
init_fl5_tmr0 init fl5_tmr0

[options]
mode prove
timeout 120
depth 24

[engines]
smtbmc yices

[script]
fl4_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/rtl.f ns_formal_top.sv --top ns_formal_top -G FRAME_LEN=4 -G TMR_CTRL=1
fl5_tmr1: read_slang --max-constexpr-steps 4000000 -f rtl/rtl.f ns_formal_top.sv --top ns_formal_top -G FRAME_LEN=5 -G TMR_CTRL=1
fl4_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/rtl.f ns_formal_top.sv --top ns_formal_top -G FRAME_LEN=4 -G TMR_CTRL=0
fl5_tmr0: read_slang --max-constexpr-steps 4000000 -f rtl/rtl.f ns_formal_top.sv --top ns_formal_top -G FRAME_LEN=5 -G TMR_CTRL=0
prep -top ns_formal_top
grant: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_grant_* %d
latency: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_latency_* %d
hazard: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_hazard_* %d
mem: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_mem_* %d
queue: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_queue_* %d
addr: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_addr_* %d
init: chformal -assert -remove ns_formal_top/a_* ns_formal_top/a_init_* %d

[files]
rtl rtl
tests/formal/ns_formal_top.sv
