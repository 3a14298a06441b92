# nibble-scrub

SystemVerilog blocks for the readout of a space neutron spectrometer. The
first, **nibble_scrub** (release 1.0), is a SEC-DED error-correction and
memory-scrubbing engine for the event-buffer SRAM; the others are companion
blocks for the same instrument, each usable alone, with its own
specification, file list, checkers, tests and layout settings.

| block | what it is | specification | design files | tests |
|---|---|---|---|---|
| nibble_scrub | Hsiao SEC-DED engine with background scrubbing, TMR control state, initialization sweep | [doc/spec.rst](doc/spec.rst) | `rtl/rtl.f`, `rtl/chk.f` | `tests/model`, `tests/unit`, `tests/top`, `tests/formal`, `tests/mutants`, `tests/gate` |
| evt_builder | packs detector hits into 32-bit buffer words, writes them through nibble_scrub's write port | [doc/evt_builder.rst](doc/evt_builder.rst) | `rtl/evt_builder/evt_builder.f`, `rtl/evt_builder/chk/chk.f` | `tests/evt_builder` (proofs in `tests/evt_builder/formal`), `tests/gate/test_gate_evt_builder.py` |
| isqrt | pipelined non-restoring integer square root with valid/ready and a registered two-entry output buffer | [doc/isqrt.rst](doc/isqrt.rst) | `rtl/isqrt/isqrt.f`, `rtl/isqrt/chk/chk.f` | `tests/isqrt` (proofs in `formal/`), `tests/gate/test_gate_isqrt.py` |
| cfg_bank | APB4 configuration register bank in TMR with voter refresh, write lock and upset monitor | [doc/cfg_bank.rst](doc/cfg_bank.rst) | `rtl/cfg_bank/cfg_bank.f`, `rtl/cfg_bank/chk/chk.f` | `tests/cfg_bank` (proofs in `formal/`), `tests/gate/test_gate_cfg_bank.py` |
| safe_seq | windowed watchdog and safe-mode sequencer for the readout controller (high voltage, readout enable, controller reset), all state in TMR | [doc/safe_seq.rst](doc/safe_seq.rst) | `rtl/safe_seq/safe_seq.f`, `rtl/safe_seq/chk/chk.f` | `tests/safe_seq` (proofs in `formal/`), `tests/gate/test_gate_safe_seq.py` |
| hk_uart | housekeeping-telemetry framer: snapshot of 16-bit words and pulse counters, CRC-16/CCITT-FALSE frame, UART with fractional baud divisor | [doc/hk_uart.rst](doc/hk_uart.rst) | `rtl/hk_uart/hk_uart.f`, `rtl/hk_uart/chk/chk.f` | `tests/hk_uart` (proofs in `formal/`), `tests/gate/test_gate_hk_uart.py` |
| spec_hist | energy-spectrum histogrammer: one event per cycle into Hsiao-coded bin counters in two external 1R1W SRAM banks, hazard forwarding, double-buffered periods with read-and-clear readout | [doc/spec_hist.rst](doc/spec_hist.rst) | `rtl/spec_hist/spec_hist.f`, `rtl/spec_hist/chk/chk.f` | `tests/spec_hist` (proofs in `formal/`), `tests/gate/test_gate_spec_hist.py` |

The triple-modular-redundancy primitives (`ns_tmr_reg`, `ns_majority`, with
their package `ns_tmr_pkg`) live in `rtl/common/` and are listed in every
block's file list that uses them. spec_hist reuses nibble_scrub's Hsiao
encoder and decoder (`rtl/ns_hsiao_enc.sv`, `rtl/ns_hsiao_dec.sv` and the code
functions of `rtl/ns_pkg.sv`) through its file list; nothing is copied.

## nibble_scrub

It sits between an event writer, a readout reader and one external
single-port synchronous SRAM, and gives each client its memory access on a
fixed frame of slots:

- every word is stored with a Hsiao minimum odd-weight-column SEC-DED code
  (32 data bits, 7 check bits at the defaults);
- single-bit upsets are corrected on read, double-bit upsets are flagged;
- a background sweep reads every word once per 16,384 cycles and writes
  corrections back in a dedicated slot, cancelled if a client wrote the word
  in between;
- an initialization sweep (`init_req`, `init_busy`, `init_done`) writes the
  codeword of `INIT_DATA` to every word after power-up, in the write-back
  slots, in 16,384 cycles at the defaults;
- every report carries the corrected bit (`corr_bit`) or the syndrome
  (`uncorr_syndrome`); three saturating counters (`corr_count`,
  `uncorr_count`, `upset_count`, cleared by `count_clr`) total them;
- the frame counter, sweep pointer, initialization flag, memory command,
  read tokens, write snoop and write-back queue are held in triple modular
  redundancy with voter refresh;
- no correction, scrub, initialization or upset moves a client's timing:
  `rd_data` arrives exactly `READ_LAT` = 5 cycles after `rd_gnt`, always;
- reset never writes the memory: `mem_addr` and `mem_wdata` come from
  registers without reset and hold when `rst_n` falls (only `mem_en` and
  `mem_we` fall at once), and `mem_addr` is zero in every cycle with nothing
  to issue.

## Layout

| path | contents |
|---|---|
| `rtl/` | nibble_scrub, one module per file; `rtl.f` lists it in compile order, `chk/` and `chk.f` its bound checkers |
| `rtl/common/` | the TMR primitives shared by the blocks |
| `rtl/<block>/` | a companion block, its file list `<block>.f` and its checkers in `chk/` |
| `tests/model/`, `tests/unit/`, `tests/top/` | nibble_scrub's Python reference model (Hsiao code, write-back queue, SRAM, cycle-accurate top) and its cocotb benches |
| `tests/formal/` | SymbiYosys harnesses and task files of nibble_scrub's proofs |
| `tests/mutants/` | one mutant table per block, `<block>.tsv` (deliberate test bugs, planted only in copies of `rtl/`), the candidate lines each was drawn from (`<block>_candidates.txt`, made by `candidates.py`), and the runner |
| `tests/gate/` | gate-level tests of the routed netlists (release check): `test_gate.py` for nibble_scrub, `test_gate_<block>.py` for a companion (through `gate_runner.py`) |
| `tests/<block>/` | a companion block's model and benches, its proofs in `formal/` |
| `tests/cases/`, `tests/fixtures/` | test inputs written here / taken from elsewhere; none are needed yet, every stimulus comes from fixed seeds in the benches |
| `doc/` | the specifications |
| `flow/` | Yosys elaboration check, coverage merge, layout sign-off check, and per block the OpenROAD flow settings and timing constraints for sky130hd (`flow/config.mk` and `flow/constraint.sdc` are nibble_scrub's, `flow/<block>/` the others') |
| `.ci/run` | the CI entry point |

## Build and test

Tools on `PATH`: Verilator 5.052 (with `verilator_coverage`), slang,
Verible, Yosys (with `read_slang`), SymbiYosys with `yosys-smtbmc`, Yices
and Bitwuzla, Python 3.11, make, g++; for the release checks also the OpenROAD
flow scripts (`FLOW_HOME`), the sky130hd kit (`PDK_ROOT`) and Icarus
Verilog. The Python test tools (cocotb 2.1.0, galois, pytest, pytest-xdist)
go into a virtual environment in the build folder:

```sh
python3 -m venv build/venv
build/venv/bin/pip install cocotb==2.1.0 galois==0.4.12 pytest==9.2.0 pytest-xdist==3.9.0
make lint test coverage elab formal mutants
```

`bash .ci/run` does exactly that, from a clean clone, with nothing taken from
the caller's home folder. This revision runs 331 pytest items, 72 proof
tasks and 210 mutants. Its clean-clone run (of the revision before this
README's CI figures), on 8 cores shared with one layout run, passed every
stage in 30 min 4 s: lint, test (331 passed in 12 min 27 s), coverage, elab,
formal (72 tasks PASS) and mutants (29 named tests pass on the unmodified
RTL, then 210 of 210 killed, none waived).

Every target also exists per block (`make lint-isqrt`, `make test-cfg_bank`,
`make elab-evt_builder`, ...).

| target | what it runs |
|---|---|
| `make lint` | for every block at each of its parameter sets: `verilator --lint-only -Wall` and slang (warnings as errors, never-assigned variables flagged) on the design with its checkers; `verible-verilog-format --verify` on every SystemVerilog file. Each waiver is a comment with its reason on its line. |
| `make test` | every pytest file of every block: the models' own tests and all cocotb benches on Verilator, assertions on, from random initial flop values, fixed seeds. Every build is instrumented for coverage. |
| `make coverage` | runs `make test` once; for each block merges the coverage data of its builds with `verilator_coverage`, keeps the points of its own design and checker files, and fails below 90 % of line points or of branch points, or if any cover property of its specification's test plan was never hit (`flow/coverage.py`) |
| `make elab` | `flow/elab.tcl` in Yosys for every block at each parameter set: no latch, no combinational loop, no undriven or multiply driven net (`check -assert`), and every TMR register still holds three replicas and three voters after flattened synthesis |
| `make formal` | the SymbiYosys proofs of every block (`tests/formal/*.sby` for nibble_scrub, `tests/<block>/formal/*.sby`), one sby run per task with a time limit, the tasks of a block side by side on the cores; fails unless every task's status says PASS |
| `make mutants` | first runs every test a table names on the unmodified RTL and stops unless each passes; then each of the 30 faults of every block's table (`tests/mutants/<block>.tsv`) planted in its own copy of `rtl/` and run against its test, all blocks in one pool of workers; a build error, time-out or stale line is no kill; a waiver must name an eqy proof in `tests/mutants/proofs/`, which the runner runs (no table holds a waiver) |
| `make pnr` | the OpenROAD flow on sky130hd for every block, then `flow/pnr_check.py` on its reports (release check, not part of CI) |
| `make gate` | each block's gate-level tests (`tests/gate`) on the netlist `make pnr` routed, in Icarus with the sky130hd cell models (release check, not part of CI) |

Slang-based tools need `--max-constexpr-steps 4000000` for the H-matrix
constant function at `DATA_W` 64; the Makefile and flow settings pass it.

## Measured figures

nibble_scrub, release 1.0:

| figure | target | measured | by |
|---|---|---|---|
| grant-to-data latency, every read of every top-level test | 5 cycles, zero spread | min 5, max 5 | `make test` (`tests/top`) |
| sweep period between `sweep_done` pulses | 16,384 cycles (327.68 us at 50 MHz) | 16,384 cycles, all 4,096 addresses read once | `make test` (`test_full_sweep`) |
| initialization, `init_req` to `init_done` | 16,384 cycles to within one frame (specification) | 16,384 cycles with the request in phase 1; `init_busy` 16,381 to 16,384 cycles by the request's phase | `make test` (`test_init_power_up`) |
| single errors corrected, double errors detected, on the model | all | all (39 + 741 patterns at `DATA_W` 32; also 8, 16, 64) | `make test` (`tests/model/test_hsiao_model.py`) |
| TMR replicas after flattened synthesis | 3 replicas and 3 voters per protected register | 11 registers, every kept bit in 3 replicas, 3 voters each (one bit, constant at the defaults, removed from all 3) | `make elab` |
| line and branch coverage of the RTL | 90 % each | lines 95.80 % (548 of 572 points), branches 98.11 % (259 of 264); the misses are `ns_tmr_reg`'s refresh arm where the enable is tied high (the address register's among them), `ns_pkg::hsiao_encode` (elaboration only) and the counters' saturation hold at `COUNT_W` 16, as the specification's test plan lists | `make coverage` |
| cover points of the test plan | all hit | 69 of 69 hit | `make coverage` |
| key control properties | proved | 8 properties, 34 SymbiYosys tasks, all PASS (unbounded, k-induction) | `make formal` |
| mutants | 30, each killed or at most two waived | 30 of 30 killed on this revision's RTL, none waived; 19 in control logic, lines drawn with `shuf` from 370 candidate lines; five rows (m04, m07, m14, m15, m23) follow their statements to new lines, m15's text rewritten for its changed statement | `make mutants-nibble_scrub` |

Coverage exclusions, each a `// verilator coverage_off` region with its
reason on its line, both in `rtl/ns_pkg.sv`: the constant functions that
build the H matrix (they run only at elaboration, never in simulation), and
the `ns_types` class, a namespace for typedefs that is never constructed.
The line and branch points of the checkers and bench-side HDL are left out
by `flow/coverage.vlt`; their cover properties count.

The formal proofs of the whole block run at reduced widths (`DATA_W` 8,
`ADDR_W` 3, `DEPTH` 5, at `FRAME_LEN` 4 and 5, `TMR_CTRL` 1 and 0); the
scheduler and pipeline proofs at full size. The specification's section
"Formal proofs" lists every task, its parameters and its assumptions.

Companion blocks:

| block | figure | target | measured | by |
|---|---|---|---|---|
| evt_builder | worst hit strobe to `wr_req` | 383 cycles (specification's bound at the defaults) | 316 cycles, also through nibble_scrub | `make test-evt_builder` |
| evt_builder | sustained rate without loss | one word per nibble_scrub frame | 0.938 words per frame at 15 hits per 16 frames, 0.9998 at one hit per frame, no loss | `make test-evt_builder` |
| isqrt | results | exact against `math.isqrt` | all 65,536 radicands at `RADICAND_W` 16 (six builds), corner and random values at 32 and 64 | `make test-isqrt` |
| isqrt | throughput with `out_ready` high | one result per cycle | 1.000, also right after back-pressure (`in_ready` high again the cycle after `out_ready`) | `make test-isqrt` |
| isqrt | latency | `ROOT_W / BITS_PER_CYCLE + 1` cycles (9 at the defaults) | every result in its specified cycle; equal to the latency for every result at full rate | `make test-isqrt` |
| cfg_bank | single-replica upset in every configuration and lock bit | no output change, sticky bit set, counted once | all 514 bits at the defaults | `make test-cfg_bank` |
| cfg_bank, evt_builder | TMR replicas after flattened synthesis | 3 replicas, 3 voters | 18 and 9 registers intact | `make elab` |
| evt_builder | line and branch coverage, cover points | 90 % each, all hit | lines 97.86 % (641 of 655), branches 99.04 % (206 of 208; the points of the shared `ns_tmr_reg`, which changed, counted anew), 51 of 51 cover points | `make coverage` |
| isqrt | line and branch coverage, cover points | 90 % each, all hit | lines 100 % (1,158 of 1,158), branches 99.56 % (896 of 900), 44 of 44 cover points | `make coverage` |
| cfg_bank | line and branch coverage, cover points | 90 % each, all hit | lines 91.16 % (268 of 294), branches 96.81 % (91 of 94), 64 of 64 cover points | `make coverage` |
| safe_seq | line and branch coverage, cover points | 90 % each, all hit | lines 98.06 % (304 of 310), branches 97.90 % (233 of 238), 59 of 59 cover points | `make coverage` |
| hk_uart | line and branch coverage, cover points | 90 % each, all hit | lines 98.18 % (323 of 329), branches 100 % (80 of 80), 33 of 33 cover points | `make coverage` |
| spec_hist | line and branch coverage, cover points | 90 % each, all hit | lines 95.71 % (223 of 233), branches 97.46 % (115 of 118), 41 of 41 cover points | `make coverage` |
| evt_builder | key control properties | proved | 12 properties, 14 SymbiYosys tasks, all PASS (unbounded, k-induction), at reduced and full sizes | `make formal-evt_builder` |
| isqrt | key properties | proved | handshake rules, no result lost or created, results in order with their tags, root and remainder exact: 4 tasks at `RADICAND_W` 8, all PASS | `make formal-isqrt` |
| cfg_bank | key properties | proved | writes within mask and lanes, no change on `pslverr`, lock by the key rule, one replica upset changes no output, sticky bit at the next edge: 5 tasks, all PASS | `make formal-cfg_bank` |
| safe_seq | timed states | `T * PRESCALE + 1` cycles each (specification) | exact at `PRESCALE` 3, at 1 with `T` 65,535 (65,536 cycles) and at 50,000 with `T` 1 (50,001 cycles); every SAFE_ENTRY edge at its stated cycle | `make test-safe_seq` |
| safe_seq | single-replica upsets | no output change | every replica bit of all 13 TMR registers in all 6 states: 1,638 upsets at the defaults, 954 at `PRESCALE` 3, none changed an output | `make test-safe_seq` |
| safe_seq | key properties | proved | high voltage only in RUN and WARN, readout off only after the ramp-down time, controller reset exactly in ENTRY_RESET and LATCHED and for the reset time, SAFE left only after a correct exit, one replica upset changes no output: 5 tasks, all PASS | `make formal-safe_seq` |
| hk_uart | baud rate at 50 MHz | within 0.5 % of nominal, each bit within one clock of the others | 9,600: +0.0005 % (bits 5,208/5,209 cycles); 57,600: -0.0002 % (868/869); 115,200: +0.0064 % (434); 230,400: +0.0064 % (217) | `make test-hk_uart` |
| hk_uart | frames | every byte as the frame model, CRC as `binascii.crc_hqx` | every frame of every test decoded by the bench's receiver model and checked; every pulse counted once | `make test-hk_uart` |
| hk_uart | single-replica upsets | no byte on the line changed | all 327 replica bits at the defaults: `uart_tx` and `busy` unchanged, `tmr_err` one cycle later | `make test-hk_uart` |
| hk_uart | key properties | proved | line idle high outside a frame, every pulse counted once at a reduced counter width, one replica upset changes no output: 5 tasks, all PASS | `make formal-hk_uart` |
| spec_hist | sustained rate | one event per cycle, no loss | 1.000 events per cycle, none lost or doubled: the same bin 4,000 times in a row in both banks, a bin repeating at every distance 1 to 6, uniform, peak, burst and dense-repeat streams | `make test-spec_hist` |
| spec_hist | readout of a full bank | `NUM_BINS` + header words cycles without stalls | 1,032 cycles (20.64 us at 50 MHz); words plus stalls exactly with back-pressure | `make test-spec_hist` |
| spec_hist | readout latency | first word offered `RO_LATENCY` = 4 cycles after the first READOUT cycle (specification) | first `out_valid` in n+9 after a swap at the end of n, on the pins, with nine fixed back-pressure patterns and on the routed netlist | `make test-spec_hist`, `make gate-spec_hist` |
| spec_hist | pipeline | count on the write pins 4 cycles after acceptance, visible in the RAM from the fifth (specification) | as specified in every test | `make test-spec_hist` |
| spec_hist | key properties | proved | no count lost or doubled through the hazard unit, no accumulation access to the readout bank, one replica upset changes no output: 5 tasks at `VALUE_W` 4, `NUM_BINS` 8, `BIN_COUNT_W` 8, all PASS | `make formal-spec_hist` |
| every block | mutants | 30, each killed or at most two waived | 30 of 30 killed for each of the seven blocks, none waived, in this revision's clean-clone CI run | `make mutants` |

Companion coverage exclusions, each a marked region with its reason on its
line: the constant functions of `eb_pkg`, `sq_pkg`, `cb_pkg`, `wd_pkg` and
`sh_pkg` and the `sq_types` and `sh_types` classes (elaboration only), and the case items of
`cb_pkg::kind_access`, which do run (the cover point of every access type
shows it) but which Verilator 5.052 counts after the item's `return`, so
never. Each specification's section "Test plan and cover points" lists the
points still missed and why no test reaches them. The evt_builder proofs
and their parameters are in its specification's section "Formal proofs".

## Release checks

`make pnr` and `make gate` are release checks and are not part of CI. Every
block has been laid out on its present RTL and constraints (OpenROAD flow,
sky130hd, 20 ns clock, slow and fast corners), one run each: safe_seq and
spec_hist, whose RTL or constraints changed, on this revision; the other
five on the previous one, whose RTL and constraints they keep. Every port
carries a `-max` delay for setup and a `-min` delay for hold, each with its
reason in the block's constraint file: 0 ns on every input (the
neighbours' and nibble_scrub's SRAM macro's minimum clock-to-output is not
known), except spec_hist's bin RAM read data, which gets the sky130 1rw1r
macros' read timing (the data changes after the falling clock edge: -max
17.834 ns, half the period plus the largest delay after that edge, 7.834 ns
in the kit's only 100 C file; -min 10.339 ns, with the smallest, 0.339 ns);
minus the receiver's hold requirement on every output (-0.901 ns into a
neighbour's sky130hd flops, the library's largest rising-edge flop hold at
either corner; +0.052 ns on the SRAM pins of nibble_scrub and spec_hist,
the sky130 SRAM macros' hold, given at their typical point only;
-3.091 ns on safe_seq's `ctrl_rst_n`, the flops' largest removal time,
since it may drive a reset pin), and the flow repairs hold against them
with a margin of 0.1 ns (`HOLD_SLACK_MARGIN`). Every other input and output
has 30 % of the period (6 ns) as its `-max`.

| block | routed | router DRC | setup slack slow / fast | hold slack slow / fast | cells (of them tap cells) | flops | by |
|---|---|---|---|---|---|---|---|
| nibble_scrub | 3,924 nets, none unrouted | 0 | +3.172 / +6.026 ns | +0.610 / +0.116 ns | 5,202 (1,357) | 730 | `make pnr-nibble_scrub` |
| evt_builder | 14,385 nets, none unrouted | 0 | +1.255 / +9.659 ns | +0.520 / +0.114 ns | 20,426 (5,952) | 3,241 | `make pnr-evt_builder` |
| isqrt | 2,034 nets, none unrouted | 0 | +7.888 / +12.315 ns | +0.761 / +0.116 ns | 2,661 (782) | 429 | `make pnr-isqrt` |
| cfg_bank | 9,038 nets, none unrouted | 0 | +0.344 / +5.097 ns | +0.852 / +0.096 ns | 11,814 (2,805) | 1,378 | `make pnr-cfg_bank` |
| safe_seq | 2,070 nets, none unrouted | 0 | +2.459 / +9.909 ns | +0.737 / +0.063 ns | 2,494 (592) | 273 | `make pnr-safe_seq` |
| hk_uart | 5,030 nets, none unrouted | 0 | +1.926 / +9.964 ns | +0.683 / +0.066 ns | 6,398 (1,536) | 760 | `make pnr-hk_uart` |
| spec_hist | 5,776 nets, none unrouted | 0 | +1.669 / +1.809 ns | +0.847 / +0.114 ns | 7,771 (2,044) | 1,025 | `make pnr-spec_hist` |

`flow/pnr_check.py` read the reports of each run in the table and passed
it. Cells count every placed cell but fill cells. The worst setup path at
the slow corner, as `flow/pnr_check.py` prints it from the layout reports:

| block | start point | end point | slack |
|---|---|---|---|
| nibble_scrub | input `rd_req` | output `rd_gnt` | +3.172 ns |
| evt_builder | `u_packer.u_state_tmr.replica_q[47]` (packer state) | `u_age_arb.u_age_tmr.replica_q[477]` (age matrix) | +1.255 ns |
| isqrt | `u_pipe.gen_stage[7].u_stage.stage_next_partial_k[71]` | `u_pipe.gen_stage[8].u_stage.stage_next_partial_k[72]` | +7.888 ns |
| cfg_bank | input `paddr[1]` | output `pslverr` (zero-wait APB response) | +0.344 ns |
| safe_seq | `u_seq.u_out_tmr.replica_q[5]` | output `ctrl_rst_n` (through the delay cells its removal requirement needs) | +2.459 ns |
| hk_uart | input `period[2]` | `u_snapshot.snap_fr_words_q[123]` (sample register enable) | +1.926 ns |
| spec_hist | input `mem1_rd_data[26]` (bin RAM read data, 17.834 ns) | `u_readout.raw_word_y[26]` (the readout's read data register) | +1.669 ns |

The hold repair put delay cells wherever an input with its 0 ns minimum
reaches a flop, or a flop reaches an output that must hold past the edge;
that is what moved the setup figures of the combinational port-to-port
paths since the previous runs (cfg_bank's `paddr` to `pslverr` from +2.363
to +0.344 ns, nibble_scrub's worst path is now `rd_req` to `rd_gnt`).

The gate-level tests (`make gate`) ran in Icarus with the sky130hd cell
models (`-DFUNCTIONAL`, unit delays) on each of these routed netlists at
its default parameters; each started from X with `rst_n` low and checked
every control output known in every reset cycle and after it, then ran one
top-level test against the block's model in every cycle. The nibble_scrub,
evt_builder and cfg_bank benches ran on a netlist for the first time since
they moved to the shared helpers of `tests/bench_util.py`; all seven passed:

| block | from X through reset | top-level test | by |
|---|---|---|---|
| nibble_scrub | every control output known (all but `rd_data` and `mem_wdata`, which the bench leaves out as data) in every reset cycle and the 64 after it, but `mem_addr` before the first edge: its register has no reset, and it is known and 0 from the first edge in reset | writes, reads, a single-bit error corrected and written back, a double-bit error flagged and not written back, a scrub write-back; grant-to-data latency 5 for every read | `make gate-nibble_scrub` |
| evt_builder | 7 control outputs known before the first edge, in 4 reset cycles and the 65 after release, `wr_req` low (`wr_data`, the unreset FIFO storage, left out) | hits on several channels and in one cycle, a loss burst with the writer stalled, skipped and spurious grants, an epoch boundary, a reset in operation; every granted word, address and `lost_count` as the model's; latency at most 253 cycles where the bound's conditions hold | `make gate-evt_builder` |
| isqrt | `in_ready` and `out_valid` known and low in reset, then as the slot model after release (results, unreset, left out) | 2,687 results against `math.isqrt` in order: corner values at full rate, gaps, back-pressure, a full stall, resets with results in flight | `make gate-isqrt` |
| cfg_bank | all 5 outputs known and at their reset values before the first edge, in 4 reset cycles and the 17 after release | 1,937 APB transfers against the register model in every cycle: every register kind, byte lanes and masks, error responses, lock and keys, back-to-back transfers, single-replica upsets forced on the netlist's replica nets, 28 resets in operation | `make gate-cfg_bank` |
| safe_seq | every output known and at its reset value (high voltage off, readout on, controller held in reset, state RUN, causes and counts zero) before the first edge and through reset | against the model in every cycle: key alternation, every fault input recoverable and not, several causes in one cycle, the software request, safe entry and exit, the high-voltage command, the repeat latch and ground command, cause clears, a timeout and ramp-down at the default prescaler, 273 single-replica upsets forced on the replica nets, resets in operation, random traffic | `make gate-safe_seq` |
| hk_uart | with every input driven, `uart_tx` (high), `busy` and `tmr_err` known and at their reset values before the first edge, through reset and idle after release | frames at two divisors with pulses and an overrun, every output against the model in every cycle, each frame decoded by the receiver model | `make gate-hk_uart` |
| spec_hist | every output known and at its reset value before the first edge and through reset, then as the model through INIT and the start of CLEAR | against the model in every cycle: the clear from random RAM, the same bin every cycle, a bin at every distance, under- and overflow, single and double RAM upsets (bins in flight among them), a swap with events in flight, readout with back-pressure and a swap held during it, a reset in the second readout | `make gate-spec_hist` |

## Known issues

nibble_scrub:

- The formal proofs of the whole block run at reduced widths (see
  "Formal proofs" in the specification); full-size runs of the queue and
  latency tasks did not finish in the time limit.
- Every checker ignores the clock edge at simulation time 0
  (`disable iff (... || $time == 0)`): with random initial values the
  simulator can evaluate an edge there before any reset has reached the flops.
- The tests that deposit illegal frame-ring states build without checkers,
  so the ring's concurrent assertions see only legal states in simulation;
  the ring's recovery from any state is proved by `make formal`.
- The upset tests of the unprotected report registers and counters
  (`tests/top/test_top_unprotected.py`) build without the checkers:
  `ns_rep_chk` and `ns_top_chk` assert the report and counter rules that
  these upsets break; each upset is judged against the model instead.
- Five of the thirty mutants (m05, m07, m10, m15, m29) are caught only by a
  bound checker's assertion, not by a comparison with the model.
- The rule that a client read granted during an initialization is never
  written back is checked in the checkers on the token (`a_init_read_wb_ok_low`)
  and proved from the pins at reduced sizes (property 8); the checkers see
  clock edges only, so the address holding through a mid-cycle reset
  assertion is checked by `tests/top/tb_top_pins.py`, which probes inside
  the cycle, and by `a_addr_held_at_reset` at the next edge.
- A write cut short by the assertion of `rst_n` is modelled as not written;
  the specification allows the SRAM to keep the old codeword, store the new
  one or a mix of both at that address, and a mix is not modelled.
- `mem_addr` is unknown from power-up until the first clock edge (its
  register has no reset); the gate-level bench checks it known and 0 from
  the first edge in reset.
- The mutant runner takes eqy proofs for a waiver, not mcy setups.
- The correction pipeline's capture and syndrome registers load only for a
  valid in-range token; that saves power but cannot be seen at the pipeline's
  ports, so no test would notice if they loaded every cycle.
- Upsets are injected as flop bit flips just after a clock edge. Only the
  frame counter, sweep pointer and initialization flag have per-replica
  next-state logic; a transient in the shared next-state logic of the other
  protected registers is not outvoted (the specification's TMR section says
  which registers have which). `init_done`, the report registers and the
  counters are single flops; the specification lists what one upset in each
  does.
- Each top-level simulation starts from random flop values once; the later
  cocotb tests in it start from the previous test's state and go through
  reset.
- The formal harnesses in `tests/formal` are not in `make lint` (they use
  initial values and hierarchical references that only the proofs need);
  they pass slang and the Verible format check by hand.
- The gate-level tests run the netlist at the default parameters only.
- The hold constraints take the largest hold requirement of the library's
  rising-edge flops (at the slow corner, with the tables' largest clock
  slew) for both corners, and 0 ns as every input's minimum delay; a real
  neighbour's figures would ask for fewer delay cells.

evt_builder:

- The worst setup path, +1.255 ns at the slow corner, runs from the
  packer state to the age matrix (`make pnr-evt_builder`).
- Its FIFO storage (`eb_fifo_mem`, flops behind a wrapper so that a macro
  can replace it) is written from the FIFO's reset pointer: a push cut by
  the assertion of `rst_n` may land in another entry, which is harmless as
  reset empties the FIFO, but a macro put in its place would see its
  address move under a write as nibble_scrub's SRAM did.
- The latency bound is derived by argument in the specification, not
  proved. It counted three words per capture until the formal proofs found a
  capture that puts four into the stream (epoch, a status word for a loss
  counted after it, the epoch again, hit); the bound is now 383 cycles at
  the defaults, against 319 before. The measured worst case, 316 cycles, is
  under both.
- Four cover points are reached only from loaded states: the pending-loss
  count and the lost-hit total saturating (2**26 and 2**32 losses take too
  long to simulate; the tests load the counts, and the packer checker's own
  counts with them) and an age matrix with no candidate (loaded into all
  three replicas in the arbiter bench).
- Upsets in the unprotected registers (capture timestamps and heights, FIFO
  storage, `ring_level`, `tmr_err`) are tested in builds without checkers
  only, since the checkers stop at the wrong word they cause.
- Proved at reduced sizes only: one upset in any TMR replica changes no port
  (the full-size task took 140 s, over the time a CI task may take), the
  drain bound (two channels, a grant within two cycles, the readout keeping
  up), at most three words between hit words. The packer is not proved to
  recover from an arbitrary state without a reset. Matrix recovery from any
  state and the drain bound have no concurrent assertion in the checkers
  (the simulations start every matrix from reset; the bound holds only under
  the harness's assumptions).
- The formal harnesses in `tests/evt_builder/formal` are not in `make lint`,
  like nibble_scrub's; they pass slang and the Verible format check, and
  `verilator -Wall` warns on their unused signals and initial values.
- The pick register that now shortens the arbiter path may, after an upset
  of two replicas (or without TMR), hold a channel that is not the oldest
  until that channel drains; from reset the order is exact, and no harness
  proves age order from an arbitrary state.
- The mutant m04 (round-robin pointer one past the end) behaves like a
  pointer of 0 at every port; it is killed by the checker assertion
  `a_rr_pointer` added for it, not by the model.

isqrt:

- No upsets are injected: the block has no TMR (the architecture asks for
  none), so one upset in a stage's or the output buffer's valid bit creates
  or loses one result (the specification's section "Upsets" says which).
- The proofs run at `RADICAND_W` 8 only, and assume the upstream hold rule
  (a raised `in_valid` holds its radicand and tag until `in_ready`), which
  the checkers assert in simulation.
- The mutant m01 (one stage too few) is caught by the bench failing to find
  a stage it looks up, not by a wrong result.
- Four branch points are missed: the add arm of stage 1's only iteration at
  `BITS_PER_CYCLE` 1, which starts from a zero remainder that is never
  negative.
- Only the default parameter set has been through layout.

cfg_bank:

- The worst setup path is the zero-wait APB response, `paddr` to
  `pslverr`, at +0.344 ns at the slow corner (`make pnr-cfg_bank`), after
  the hold repair put delay cells on the inputs; it passes with the least
  margin of the seven blocks.
- The TMR proof runs at three registers with a table of its own; the
  register-rule proofs also at the defaults.
- Not tested: voter faults, and upsets of the unprotected flops while
  `rst_n` is low (in RTL simulation a value deposited into a flop held in
  asynchronous reset lasts until the next edge, where the flop's reset
  would override it at once).
- The status registers' upset has no cover point (no checker sees the
  status words); its test checks the word read.
- `paddr` to `pslverr` and `pready` are combinational, as a zero-wait APB
  slave must be; the voters of read-only bits stay in the netlist (about 360
  cells at the defaults).
- A non-default table of reset values and masks cannot be given in the
  Makefile's parameter sets (a sized literal breaks the shell); the tests
  build one such set through pytest.

All blocks:

- CI time: this revision's clean-clone `bash .ci/run` took 30 min 4 s on a
  machine shared with one layout run (those of the two landings before
  took 55 and 93 min on busier machines), at the half hour the requirements
  aim at only when the machine is quiet: seven blocks' tests and 210
  mutants, each mutant a Verilator build of its own. The blocks' tests
  share one pytest run, the mutants one pool and each block's proofs run
  side by side on the cores.
- The companions' proof tasks have a time limit of 120 s each, as
  nibble_scrub's; alone they take up to 45 s, and nibble_scrub's queue tasks
  up to 86 s on a loaded machine.

All blocks: the gate-level tests run each netlist at its default parameters
only, with unit delays (no SDF back-annotation), so they say nothing about
timing; static timing is the layout flow's.

safe_seq:

- `ctrl_rst_n` is low from the assertion of `rst_n` through cycle 0 and
  rises at the edge that ends cycle 0; `readout_en` stays high through
  reset (the specification's choice: reset keeps the readout on, as RUN
  does), so it rises at the assertion of `rst_n` when reset comes in
  ENTRY_RESET, SAFE or LATCHED. High voltage is off after reset until its
  command.
- The rule that `ctrl_rst_n` rises only at a clock edge
  (`a_ctrl_rst_rise_at_edge`) is an immediate assertion, checked in RTL
  simulation only: the proofs sample `rst_n` once per cycle and the gate
  bench samples at falling edges, so neither sees inside a cycle. The
  between-edges test runs at the defaults only (`TMR_CTRL` 1).
- A state planted into all replicas at once (two or more upsets in one
  cycle, or one without TMR) shows the outputs of the state before it for
  that cycle; the output register's decode then follows one cycle later.
  The planted-state tests therefore run without the checkers; the checker
  trip tests plant the output register with the state.
- The checker rule that a replica disagreement is healed at the next edge
  assumes no register is upset in two consecutive cycles; the benches never
  do that.
- `wd_vote_chk` is bound to the module `ns_tmr_reg`, so a build that
  compiles safe_seq's checkers beside another block would check that
  block's TMR registers too.
- The proofs run at `TIME_W` 3, two fault inputs, `REPEAT_LIMIT` 2,
  `COUNT_W` 3 and `PRESCALE` 1 and 3.

hk_uart:

- The data registers (snapshot, pulse counters and samples, overrun counter
  and sample, CRC) are plain flops by design: one upset corrupts one word
  of one frame (the CRC covers the flipped value) or one frame's CRC, as the
  specification lists.
- `busy` is decoded from the voted framer state through a compare, not
  taken straight from a flop (`uart_tx` is a voted flop).
- With `TMR_CTRL` 0, or two upsets in one cycle, an illegal framer state
  abandons the frame (the line goes high one cycle later, the frame counter
  does not step): the specified safe state.
- The slow baud rates (9,600 and 57,600) are measured over a one-word frame
  to keep simulation time down; 115,200 and 230,400 over the default frame.
- Six line points of `hk_pkg`'s constant functions (elaboration only) are
  counted as missed; they are not excluded.
- The worst path is the combinational start decision from `period` to the
  sample registers' enables (+2.158 ns at the slow corner), so that a frame
  samples in the request's own cycle.

spec_hist:

- The bin RAMs' read data is timed from the sky130 1rw1r macros' Liberty
  files: the only file at 100 C, the slow corner's temperature, is a typical
  one (TT, 1.8 V), so the macros' read time at the slow corner itself (1.6 V)
  is not known and may be later than the 17.834 ns the constraint takes. The
  read data goes straight into a register, and that path is the block's
  worst (+1.669 ns at the slow corner), the margin left for it.
- The readout control's recoveries from a state the voters cannot outvote
  (a FIFO count above 4, an issue index beyond the last word, a stage index
  at or beyond it) are specified but no test plants them; of the
  unprotected registers, only the two read data registers are upset by the
  benches.
- The checkers' rule that each read data register holds the word on its
  read pins accepts a one-bit difference, since the benches upset single
  bits of those registers on purpose; a load wrong in one bit only is
  caught by the count checks, not there. The checkers decode with the
  project's own Hsiao decoder (the model builds its own check matrix), and
  the count proof runs on a clean RAM model, so stage C's correction and
  restart are checked in simulation only.
- Its RAM pins are decoded from the pipeline registers with their enables,
  so at the assertion of `rst_n` the write addresses and data change with
  the enables, and a write cut short may store a codeword at another bin.
  The clear that follows every reset rewrites every bin of both banks before
  the first event, so nothing of it survives (the specification's Reset
  section); nibble_scrub, whose memory outlives reset, holds its pins instead.
- A `period_end` while a swap is already held is absorbed: that period
  boundary is lost (the prolonged period's header says it was late).
- After an illegal bank-control state (two replicas upset, or one without
  TMR) the block restarts the clear of both banks: counts of events in the
  pipeline are dropped and a readout in progress ends with `out_valid`
  falling without a handshake; the specification states this recovery.
- Errors found by the readout path are counted in the header of the next
  readout (the header precedes the bins); those of the last readout before
  a reset are never reported.
- A single error in a saturated bin is corrected and reported and the event
  counted as saturated; the specification was changed to say so when the
  tests found the RTL doing it (the first text allowed one flag only).
- Saturation at the default `BIN_COUNT_W` 24 is tested from a near-maximum
  count loaded into a RAM word, without the checkers (their count tracking
  rightly rejects a loaded word); the reduced build saturates for real with
  the checkers on. Illegal states and the period-number wrap run without the
  checkers as well.
- The gate-level test injects no replica upsets; those run in RTL only.
- The proofs run at `VALUE_W` 4, `NUM_BINS` 8, `BIN_COUNT_W` 8.
- Two line points of nibble_scrub's shared files are missed in spec_hist's
  builds (the unused `hsiao_encode` function and the disabled-replica arm of
  `ns_tmr_reg`).
