# nibble-scrub and its companion blocks: lint, test, coverage, elab, formal
# and mutants run in CI; pnr and gate are the release checks. Every target
# exists per block (lint-<block>, test-<block>, coverage-<block>,
# elab-<block>, formal-<block>, pnr-<block>, gate-<block>); the plain target
# runs all blocks that have it.
# Tools come from PATH; the Python test tools from the venv that .ci/run makes in $(BUILD).

BUILD ?= build
BUILD_ABS := $(abspath $(BUILD))
PYTHON ?= $(BUILD_ABS)/venv/bin/python
JOBS ?= $(shell nproc)

SLANG_FLAGS := --max-constexpr-steps 4000000
# Warnings are errors; a never-assigned variable, which Yosys would read as
# undriven x without complaint, is one of them.
SLANG_LINT_FLAGS := $(SLANG_FLAGS) -Wunassigned-variable -Werror

# Each block: its design file list, its checker file list, its tests, its
# layout settings and its parameter sets (CONFIGS names them; <config>_PARAMS
# holds the overrides, empty for the defaults).
BLOCKS := nibble_scrub

nibble_scrub_RTL := rtl/rtl.f
nibble_scrub_CHK := rtl/chk.f
nibble_scrub_TESTS := tests/model tests/unit tests/top
nibble_scrub_FLOW := flow/config.mk
nibble_scrub_CONFIGS := default alt
nibble_scrub_default_PARAMS :=
# The second configuration: out-of-range addresses, idle phases, no TMR.
nibble_scrub_alt_PARAMS := DATA_W=16 DEPTH=3000 FRAME_LEN=5 TMR_CTRL=0
# Yes when the block holds ns_tmr_reg instances whose replicas elab counts.
nibble_scrub_TMR := yes
# Bench-side HDL (test wrappers), linted with the block's design files.
nibble_scrub_TB_HDL := $(wildcard tests/unit/hdl/*.sv tests/top/hdl/*.sv)
# Gate-level tests of the routed netlist (release check).
nibble_scrub_GATE_TESTS := tests/gate/test_gate.py
GATE_BLOCKS += nibble_scrub
# SymbiYosys proof files; their file paths are relative to the repository root.
nibble_scrub_FORMAL := tests/formal/ns_sched.sby tests/formal/ns_pipe.sby tests/formal/ns_top.sby
FORMAL_BLOCKS += nibble_scrub
# Line, branch and cover-point coverage measured against the thresholds below.
COVERAGE_BLOCKS += nibble_scrub

BLOCKS += isqrt
isqrt_RTL := rtl/isqrt/isqrt.f
isqrt_CHK := rtl/isqrt/chk/chk.f
isqrt_TESTS := tests/isqrt
isqrt_FLOW := flow/isqrt/config.mk
isqrt_CONFIGS := default bpc1 bpc4 frac4 w16 w64 w64_frac4_bpc4
isqrt_default_PARAMS :=
# One and four root bits per stage, fraction bits, the narrowest and widest
# tested radicands, and the widest of all, with the longest stage.
isqrt_bpc1_PARAMS := BITS_PER_CYCLE=1
isqrt_bpc4_PARAMS := BITS_PER_CYCLE=4
isqrt_frac4_PARAMS := FRAC_BITS=4
isqrt_w16_PARAMS := RADICAND_W=16
isqrt_w64_PARAMS := RADICAND_W=64
isqrt_w64_frac4_bpc4_PARAMS := RADICAND_W=64 FRAC_BITS=4 BITS_PER_CYCLE=4
isqrt_TMR := no
COVERAGE_BLOCKS += isqrt
# Gate-level tests of the routed netlist (release check).
isqrt_GATE_TESTS := tests/gate/test_gate_isqrt.py
GATE_BLOCKS += isqrt
isqrt_TB_HDL := $(wildcard tests/isqrt/hdl/*.sv)
# SymbiYosys proof files; their file paths are relative to the repository root.
isqrt_FORMAL := tests/isqrt/formal/sq_block.sby
FORMAL_BLOCKS += isqrt

# Coverage thresholds of the requirements' sign-off, in percent of the design's
# line and branch points; every cover property must be hit as well.
COVERAGE_MIN_LINE := 90
COVERAGE_MIN_BRANCH := 90

BLOCKS += cfg_bank
cfg_bank_RTL := rtl/cfg_bank/cfg_bank.f
cfg_bank_CHK := rtl/cfg_bank/chk/chk.f
cfg_bank_TESTS := tests/cfg_bank
cfg_bank_FLOW := flow/cfg_bank/config.mk
cfg_bank_CONFIGS := default alt
cfg_bank_default_PARAMS :=
# The second configuration: fewer registers and status words, no TMR, a
# narrow counter and the smallest address window.
cfg_bank_alt_PARAMS := NUM_REGS=5 NUM_STATUS=3 TMR_CTRL=0 COUNT_W=4 ADDR_W=9
cfg_bank_TMR := yes
COVERAGE_BLOCKS += cfg_bank
# Gate-level tests of the routed netlist (release check).
cfg_bank_GATE_TESTS := tests/gate/test_gate_cfg_bank.py
GATE_BLOCKS += cfg_bank
cfg_bank_TB_HDL := $(wildcard tests/cfg_bank/hdl/*.sv)
# SymbiYosys proof files; their file paths are relative to the repository root.
cfg_bank_FORMAL := $(addprefix tests/cfg_bank/formal/,cb_bank.sby cb_tmr.sby)
FORMAL_BLOCKS += cfg_bank

BLOCKS += evt_builder

evt_builder_RTL := rtl/evt_builder/evt_builder.f
evt_builder_CHK := rtl/evt_builder/chk/chk.f
evt_builder_TESTS := tests/evt_builder
evt_builder_FLOW := flow/evt_builder/config.mk
evt_builder_CONFIGS := default small
evt_builder_default_PARAMS :=
# The second configuration: few channels (round robin wrapping at a
# non-power of two), a short FIFO, a ring that is not a power of two, no TMR.
evt_builder_small_PARAMS := NUM_CH=5 PH_W=9 FIFO_DEPTH=8 BUF_DEPTH=100 ADDR_W=7 TMR_CTRL=0
evt_builder_TMR := yes
# Gate-level tests of the routed netlist (release check).
evt_builder_GATE_TESTS := tests/gate/test_gate_evt_builder.py
GATE_BLOCKS += evt_builder
# SymbiYosys proof files; their file paths are relative to the repository root.
evt_builder_FORMAL := $(addprefix tests/evt_builder/formal/,eb_block.sby eb_arb.sby eb_tmr.sby eb_live.sby)
FORMAL_BLOCKS += evt_builder
COVERAGE_BLOCKS += evt_builder
# The integration wrapper instantiates nibble_scrub as well: it is linted with
# both blocks' design files, as its test compiles it.
evt_builder_SYSTEM_HDL := tests/evt_builder/hdl/eb_scrub_system.sv
evt_builder_SYSTEM_WITH := nibble_scrub
evt_builder_TB_HDL := $(filter-out $(evt_builder_SYSTEM_HDL),$(wildcard tests/evt_builder/hdl/*.sv))

BLOCKS += safe_seq

safe_seq_RTL := rtl/safe_seq/safe_seq.f
safe_seq_CHK := rtl/safe_seq/chk/chk.f
safe_seq_TESTS := tests/safe_seq
safe_seq_FLOW := flow/safe_seq/config.mk
safe_seq_CONFIGS := default small
safe_seq_default_PARAMS :=
# The second configuration: a short prescaler, narrow times, few fault
# inputs, a low repeat limit, a short fault counter, no TMR.
safe_seq_small_PARAMS := PRESCALE=3 TIME_W=4 NUM_FAULT=3 REPEAT_LIMIT=2 COUNT_W=3 TMR_CTRL=0
safe_seq_TMR := yes
# SymbiYosys proof files; their file paths are relative to the repository root.
safe_seq_FORMAL := $(addprefix tests/safe_seq/formal/,wd_block.sby wd_tmr.sby)
FORMAL_BLOCKS += safe_seq
COVERAGE_BLOCKS += safe_seq
safe_seq_TB_HDL := $(wildcard tests/safe_seq/hdl/*.sv)
# Gate-level tests of the routed netlist (release check).
safe_seq_GATE_TESTS := tests/gate/test_gate_safe_seq.py
GATE_BLOCKS += safe_seq

BLOCKS += hk_uart
hk_uart_RTL := rtl/hk_uart/hk_uart.f
hk_uart_CHK := rtl/hk_uart/chk/chk.f
hk_uart_TESTS := tests/hk_uart
hk_uart_FLOW := flow/hk_uart/config.mk
hk_uart_CONFIGS := default small
hk_uart_default_PARAMS :=
# The second configuration: few words, a narrow counter and period, odd
# parity with two stop bits, no TMR.
hk_uart_small_PARAMS := NUM_HK=3 NUM_PULSE=2 CNT_W=4 PERIOD_W=12 PARITY=2 STOP_BITS=2 TMR_CTRL=0
hk_uart_TMR := yes
COVERAGE_BLOCKS += hk_uart
# SymbiYosys proof files; their file paths are relative to the repository root.
hk_uart_FORMAL := $(addprefix tests/hk_uart/formal/,hk_block.sby hk_tmr.sby)
FORMAL_BLOCKS += hk_uart
hk_uart_TB_HDL := $(wildcard tests/hk_uart/hdl/*.sv)
# Gate-level tests of the routed netlist (release check).
hk_uart_GATE_TESTS := tests/gate/test_gate_hk_uart.py
GATE_BLOCKS += hk_uart

BLOCKS += spec_hist

spec_hist_RTL := rtl/spec_hist/spec_hist.f
spec_hist_CHK := rtl/spec_hist/chk/chk.f
spec_hist_TESTS := tests/spec_hist
spec_hist_FLOW := flow/spec_hist/config.mk
spec_hist_CONFIGS := default small
spec_hist_default_PARAMS :=
# The second configuration: a narrow value, a bin count that is not a power
# of two, a short bin counter that saturates after 255 events, no TMR.
spec_hist_small_PARAMS := VALUE_W=10 NUM_BINS=40 BIN_COUNT_W=8 TMR_CTRL=0
spec_hist_TMR := yes
# Verilator waivers of the files the block reads from nibble_scrub, each with its reason.
spec_hist_VLT := flow/spec_hist/lint.vlt
COVERAGE_BLOCKS += spec_hist
spec_hist_TB_HDL := $(wildcard tests/spec_hist/hdl/*.sv)
# Gate-level tests of the routed netlist (release check).
spec_hist_GATE_TESTS := tests/gate/test_gate_spec_hist.py
GATE_BLOCKS += spec_hist
spec_hist_FORMAL := $(addprefix tests/spec_hist/formal/,sh_block.sby sh_count.sby sh_tmr.sby)
FORMAL_BLOCKS += spec_hist

# Files a block's lint reads: design, checkers and bench-side HDL.
block_files = $(shell grep -hv '^\#' $($(1)_RTL) $($(1)_CHK)) $($(1)_TB_HDL) $($(1)_SYSTEM_HDL)
# A block's design and checker files followed by those of the block its
# system wrapper adds, each file once and in list order (packages before
# their users), as the wrapper's test compiles them.
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
system_lists = $($(1)_RTL) $($(1)_CHK) $($($(1)_SYSTEM_WITH)_RTL) $($($(1)_SYSTEM_WITH)_CHK)
system_files = $(call uniq,$(shell grep -hv '^\#' $(call system_lists,$(1))))
SV_FILES := $(sort $(foreach block,$(BLOCKS),$(call block_files,$(block))))

.PHONY: all lint lint-verilator lint-slang lint-format test coverage elab formal mutants pnr gate clean
# Per-block targets are pattern rules, which make skips for .PHONY targets.

all: lint test elab

lint: lint-verilator lint-slang lint-format
lint-verilator: $(addprefix lint-verilator-,$(BLOCKS))
lint-slang: $(addprefix lint-slang-,$(BLOCKS))
$(foreach block,$(BLOCKS),$(eval lint-$(block): lint-verilator-$(block) lint-slang-$(block) lint-format))

lint-verilator-%:
	$(foreach config,$($*_CONFIGS),\
	  verilator --lint-only -Wall $($*_VLT) -f $($*_RTL) -f $($*_CHK) --top-module $* \
	    $(addprefix -G,$($*_$(config)_PARAMS)) &&) true
	$(foreach tb,$($*_TB_HDL),\
	  verilator --lint-only -Wall $($*_VLT) -f $($*_RTL) $(tb) --top-module $(basename $(notdir $(tb))) &&) true
	$(foreach tb,$($*_SYSTEM_HDL),\
	  verilator --lint-only -Wall $(call system_files,$*) $(tb) --top-module $(basename $(notdir $(tb))) &&) true

lint-slang-%:
	$(foreach config,$($*_CONFIGS),\
	  slang $(SLANG_LINT_FLAGS) -f $($*_RTL) -f $($*_CHK) --top $* \
	    $(addprefix -G,$($*_$(config)_PARAMS)) &&) true
	$(foreach tb,$($*_SYSTEM_HDL),\
	  slang $(SLANG_LINT_FLAGS) $(call system_files,$*) $(tb) --top $(basename $(notdir $(tb))) &&) true

lint-format:
	@for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file || { echo "format check failed: $$file"; exit 1; }; \
	done
	@echo "verible-verilog-format --verify: $(words $(SV_FILES)) files clean"

# Every simulation writes coverage data into its build folder as
# coverage-<design file list>-<run>.dat. A test run first deletes what earlier
# runs left, so that coverage merges only the data of this run.
coverage_stem = $(basename $(notdir $($(1)_RTL)))
clear_coverage = rm -f $(wildcard $(BUILD_ABS)/sim/*/coverage-$(call coverage_stem,$(1))-*.dat)

test:
	$(foreach block,$(BLOCKS),$(call clear_coverage,$(block)) &&) true
	NS_BUILD_DIR=$(BUILD_ABS) $(PYTHON) -m pytest -n $(JOBS) -p no:cacheprovider \
	  $(foreach block,$(BLOCKS),$($(block)_TESTS))

test-%:
	$(call clear_coverage,$*)
	NS_BUILD_DIR=$(BUILD_ABS) $(PYTHON) -m pytest -n $(JOBS) -p no:cacheprovider $($*_TESTS)

# Each fault of a block's table (tests/mutants/<block>.tsv), planted in a copy of rtl/, must
# make its test fail; `make mutants` runs every table's faults in one pool of workers.
mutants:
	$(PYTHON) tests/mutants/run_mutants.py --build $(BUILD_ABS)/mutants --jobs $(JOBS)

mutants-%:
	$(PYTHON) tests/mutants/run_mutants.py --build $(BUILD_ABS)/mutants --jobs $(JOBS) \
	  --table tests/mutants/$*.tsv

# Merges what the test run wrote, so the suite runs once: `make test coverage`
# (or `make coverage`) runs every test once; coverage-<block> runs that block's.
run_coverage = $(PYTHON) flow/coverage.py --sim-dir $(BUILD_ABS)/sim \
	  --file-list $($(1)_RTL) --chk-list $($(1)_CHK) --out $(BUILD_ABS)/coverage/$(1) \
	  --min-line $(COVERAGE_MIN_LINE) --min-branch $(COVERAGE_MIN_BRANCH)

coverage: test
	$(foreach block,$(COVERAGE_BLOCKS),$(call run_coverage,$(block)) &&) true

coverage-%: test-%
	$(call run_coverage,$*)

elab: $(addprefix elab-,$(BLOCKS))

elab-%:
	mkdir -p $(BUILD_ABS)/elab
	$(foreach config,$($*_CONFIGS),\
	  NS_TOP=$* NS_FILES=$($*_RTL) NS_TMR=$($*_TMR) NS_PARAMS="$($*_$(config)_PARAMS)" \
	    yosys -q -l $(BUILD_ABS)/elab/$*_$(config).log -c flow/elab.tcl &&) true

formal: $(addprefix formal-,$(FORMAL_BLOCKS))

# One sby run per task, so that each task's own time limit (in its .sby file)
# counts from its start; FORMAL_KILL stops an sby that hangs after it. The
# tasks run side by side, JOBS at a time, each on one core. Every task must
# leave a status file saying PASS: FAIL, UNKNOWN, TIMEOUT, ERROR or a missing
# file fails the target.
FORMAL_KILL := 300
formal_dir = $(BUILD_ABS)/formal/$(1)

formal-%:
	@[ -n "$($*_FORMAL)" ] || { echo "formal-$*: no proof files named"; exit 1; }
	rm -rf $(call formal_dir,$*) && mkdir -p $(call formal_dir,$*)
	@for sby in $($*_FORMAL); do \
	  tasks=$$(sby --dumptasks $$sby) && [ -n "$$tasks" ] || { echo "$$sby: no tasks" >&2; exit 1; }; \
	  for task in $$tasks; do echo "$$sby $$task"; done; \
	done > $(call formal_dir,$*)/tasks
	@xargs -P $(JOBS) -L 1 sh -c 'dir=$(call formal_dir,$*)/$$(basename $$0 .sby)_$$1; \
	  timeout $(FORMAL_KILL) sby -f -j 1 -d $$dir $$0 $$1 > $$dir.log 2>&1; true' \
	  < $(call formal_dir,$*)/tasks
	@status=0; while read -r sby task; do \
	  dir=$(call formal_dir,$*)/$$(basename $$sby .sby)_$$task; \
	  result=$$(cat $$dir/status 2>/dev/null || echo MISSING); \
	  echo "$$sby $$task: $$result"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done < $(call formal_dir,$*)/tasks; exit $$status

# Release checks, outside CI: the layout flow with its sign-off check, then the
# gate-level tests of the routed netlist.
pnr: $(addprefix pnr-,$(BLOCKS))
gate: $(addprefix gate-,$(GATE_BLOCKS))

pnr_results = $(BUILD_ABS)/pnr/$(1)/results/sky130hd/$(1)/base
pnr-%:
	mkdir -p $(BUILD_ABS)/pnr/$*
	$(MAKE) -C $(BUILD_ABS)/pnr/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$($*_FLOW) NS_REPO=$(CURDIR) NUM_CORES=$(JOBS)
	python3 flow/pnr_check.py $(BUILD_ABS)/pnr/$*/reports/sky130hd/$*/base

gate-%:
	NS_BUILD_DIR=$(BUILD_ABS) NS_NETLIST=$(call pnr_results,$*)/6_final.v \
	  $(PYTHON) -m pytest -p no:cacheprovider $($*_GATE_TESTS)

clean:
	rm -rf $(BUILD)
