# nibble-scrub

A SEC-DED error-correction and memory-scrubbing engine in SystemVerilog for
the event-buffer SRAM of a space neutron spectrometer. It sits between an
event writer, a readout reader and one external single-port synchronous
SRAM, and gives each client its memory access on a fixed frame of slots:

- every word is stored with a Hsiao minimum odd-weight-column SEC-DED code
  (32 data bits, 7 check bits at the defaults);
- single-bit upsets are corrected on read, double-bit upsets are flagged;
- a background sweep reads every word once per 16,384 cycles and writes
  corrections back in a dedicated slot, cancelled if a client wrote the word
  in between;
- the frame counter, sweep pointer, memory command, read tokens, write snoop
  and write-back queue are held in triple modular redundancy with voter
  refresh;
- no correction, scrub or upset moves a client's timing: `rd_data` arrives
  exactly `READ_LAT` = 5 cycles after `rd_gnt`, always.

The specification is [doc/spec.rst](doc/spec.rst): ports, parameters, the H
matrix and its construction rule, the frame schedule, the pipeline, the
write-back queue and hazard rule, every error case, TMR and reset.

## Layout

| path | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl.f` lists it in compile order |
| `rtl/chk/` | bound checker modules (assertions); `chk.f` lists them |
| `tests/model/` | Python reference model: Hsiao code, write-back queue, SRAM, cycle-accurate top |
| `tests/unit/`, `tests/top/` | cocotb benches and the pytest files that build and run them |
| `tests/cases/`, `tests/fixtures/` | test inputs written here / taken from elsewhere; none are needed yet, every stimulus comes from fixed seeds in the benches |
| `doc/` | the specification |
| `flow/` | Yosys elaboration check, OpenROAD flow settings and timing constraints for sky130hd |
| `.ci/run` | the CI entry point |

## Build and test

Tools on `PATH`: Verilator 5.052, slang, Verible, Yosys (with `read_slang`),
Python 3.11, make, g++. The Python test tools (cocotb 2.1.0, galois, pytest,
pytest-xdist) go into a virtual environment in the build folder:

```sh
python3 -m venv build/venv
build/venv/bin/pip install cocotb==2.1.0 galois==0.4.12 pytest==9.2.0 pytest-xdist==3.9.0
make lint test elab
```

`bash .ci/run` does exactly that, from a clean clone, with nothing taken from
the caller's home folder. From a clean clone it took 2 min 14 s on 8 cores
and 6 min 54 s held to 2 cores with `taskset`.

| target | what it runs |
|---|---|
| `make lint` | `verilator --lint-only -Wall` and slang (warnings as errors, never-assigned variables flagged) on the whole design with its checkers, at the defaults and at the second configuration; `verible-verilog-format --verify` on every SystemVerilog file. Each waiver is a comment with its reason on its line. |
| `make test` | every pytest file under `tests/`: the model's own tests and all cocotb benches on Verilator, assertions on, from random initial flop values, fixed seeds |
| `make elab` | `flow/elab.tcl` in Yosys at both configurations: no latch, no combinational loop, no undriven or multiply driven net (`check -assert`; a variable never assigned at all reads as x in Yosys, so `make lint` catches that one), and every TMR register still holds three replicas and three voters after flattened synthesis |
| `make pnr` | the OpenROAD flow on sky130hd with `flow/config.mk` (release check, not part of CI) |

Slang-based tools need `--max-constexpr-steps 4000000` for the H-matrix
constant function at `DATA_W` 64; the Makefile and flow settings pass it.

## Measured figures

| figure | target | measured | by |
|---|---|---|---|
| grant-to-data latency, every read of every top-level test | 5 cycles, zero spread | min 5, max 5 | `make test` (`tests/top`) |
| sweep period between `sweep_done` pulses | 16,384 cycles (327.68 us at 50 MHz) | 16,384 cycles, all 4,096 addresses read once | `make test` (`test_full_sweep`) |
| single errors corrected, double errors detected, on the model | all | all (39 + 741 patterns at `DATA_W` 32; also 8, 16, 64) | `make test` (`tests/model/test_hsiao_model.py`) |
| TMR replicas after flattened synthesis | 3 replicas and 3 voters per protected register | 9 registers, every kept bit in 3 replicas, 3 voters each (one bit, constant at the defaults, removed from all 3) | `make elab` |

## Layout run

`make pnr` is a release check and is not part of CI. It was run once on the
RTL of this revision (OpenROAD flow, sky130hd, 20 ns clock, slow and fast
corners, delays on every port as `flow/constraint.sdc` sets them): every net
routed with no router DRC violation, worst setup slack +5.57 ns and worst
hold slack +0.30 ns over both corners, 4,105 standard cells of which 664 are
flops.

## Known issues

- Not built yet: the coverage target (90 % of lines and branches, the test
  plan's cover points), the SymbiYosys proofs of the key control properties,
  and the 30-mutant table. CI runs lint, test and elab only.
- Not done yet for a release: a top-level test on the synthesized netlist,
  and the Icarus run of that netlist from unknown values through reset.
- Every checker ignores the clock edge at simulation time 0
  (`disable iff (... || $time == 0)`): with random initial values the
  simulator can evaluate an edge there before any reset has reached the flops.
- The correction pipeline's capture and syndrome registers load only for a
  valid in-range token; that saves power but cannot be seen at the pipeline's
  ports, so no test would notice if they loaded every cycle.
- Upsets are injected as flop bit flips just after a clock edge. Only the
  frame counter and sweep pointer have per-replica next-state logic; a
  transient in the shared next-state logic of the other protected registers
  is not outvoted (the specification's TMR section says which registers have
  which).
- The long random run never fills the write-back queue; queue overflow and
  `wb_drop` are covered by the directed overflow test only.
- Each top-level simulation starts from random flop values once; the later
  cocotb tests in it start from the previous test's state and go through
  reset.
