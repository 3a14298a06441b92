# nibble-scrub: lint, test and elab run in CI; pnr is the release layout run.
# Tools come from PATH; the Python test tools from the venv that .ci/run makes in $(BUILD).

BUILD ?= build
BUILD_ABS := $(abspath $(BUILD))
PYTHON ?= $(BUILD_ABS)/venv/bin/python
JOBS ?= $(shell nproc)

SLANG_FLAGS := --max-constexpr-steps 4000000
TOP := nibble_scrub
# The second configuration: out-of-range addresses, idle phases, no TMR.
ALT_PARAMS := DATA_W=16 DEPTH=3000 FRAME_LEN=5 TMR_CTRL=0

RTL_FILES := $(shell grep -v '^\#' rtl/rtl.f)
CHK_FILES := $(shell grep -v '^\#' rtl/chk.f)
TB_HDL_FILES := $(wildcard tests/unit/hdl/*.sv)
SV_FILES := $(RTL_FILES) $(CHK_FILES) $(TB_HDL_FILES)

.PHONY: all lint lint-verilator lint-slang lint-format test elab pnr clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -f rtl/rtl.f -f rtl/chk.f --top-module $(TOP)
	verilator --lint-only -Wall -f rtl/rtl.f -f rtl/chk.f --top-module $(TOP) \
	  $(addprefix -G,$(ALT_PARAMS))
	@for tb in $(TB_HDL_FILES); do \
	  echo "verilator --lint-only -Wall $$tb"; \
	  verilator --lint-only -Wall -f rtl/rtl.f $$tb --top-module $$(basename $$tb .sv) || exit 1; \
	done

# Warnings are errors; a never-assigned variable, which Yosys would read as
# undriven x without complaint, is one of them.
SLANG_LINT_FLAGS := $(SLANG_FLAGS) -Wunassigned-variable -Werror

lint-slang:
	slang $(SLANG_LINT_FLAGS) -f rtl/rtl.f -f rtl/chk.f --top $(TOP)
	slang $(SLANG_LINT_FLAGS) -f rtl/rtl.f -f rtl/chk.f --top $(TOP) $(addprefix -G,$(ALT_PARAMS))

lint-format:
	@for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file || { echo "format check failed: $$file"; exit 1; }; \
	done
	@echo "verible-verilog-format --verify: $(words $(SV_FILES)) files clean"

test:
	NS_BUILD_DIR=$(BUILD_ABS) $(PYTHON) -m pytest -n $(JOBS) -p no:cacheprovider tests

elab:
	mkdir -p $(BUILD_ABS)/elab
	NS_TOP=$(TOP) yosys -q -l $(BUILD_ABS)/elab/default.log -c flow/elab.tcl
	NS_TOP=$(TOP) NS_PARAMS="$(ALT_PARAMS)" yosys -q -l $(BUILD_ABS)/elab/alt.log -c flow/elab.tcl

pnr:
	mkdir -p $(BUILD_ABS)/pnr
	$(MAKE) -C $(BUILD_ABS)/pnr -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/flow/config.mk NS_REPO=$(CURDIR) NUM_CORES=$(JOBS)

clean:
	rm -rf $(BUILD)
