SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

export TMPDIR := /tmp
export TERM ?= dumb

PYTHON ?= python3
MODEL_THREADS ?= 2
SUDO := $(if $(filter 0,$(shell id -u)),,sudo)
BUILD := build
VLT := rtl/lint/verilator.vlt
SLANG_ARGS := rtl/lint/slang.args
TOP_LIST := $(wildcard rtl/irz_spgemm.f)
UNIT_LISTS := $(sort $(filter-out rtl/common.f rtl/irz_spgemm.f rtl/spmm/irz_spmm.f,$(wildcard rtl/*.f rtl/*/*.f)))
COMMON_CELLS := $(filter-out irz_pkg,$(basename $(notdir $(wildcard rtl/common/*.sv))))

# shipped builds as top:list, where '-' means the common cells alone
LINT_BUILDS := $(foreach c,$(COMMON_CELLS),$(c):-) \
               $(foreach f,$(UNIT_LISTS),$(basename $(notdir $(f))):$(f)) \
               irz_spmm_src:rtl/spmm/irz_spmm.f irz_spmm_gather:rtl/spmm/irz_spmm.f \
               $(if $(TOP_LIST),irz_spgemm_top:$(TOP_LIST))
ELAB_BUILDS := $(if $(TOP_LIST),irz_spgemm_top:$(TOP_LIST),$(LINT_BUILDS))

.PHONY: help lint elab test test-unit perf mutants model synth clean

help:
	@echo "targets: lint elab test test-unit UNIT=<name> perf mutants model synth TOP=<module> clean"

lint:
	@mkdir -p $(BUILD)/lint; pass=0; fail=0; \
	for build in $(LINT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; log=$(BUILD)/lint/$$top.log; \
	  files=$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $${list#-}); \
	  if verilator -Wall --lint-only $(VLT) $$files --top-module $$top > $$log 2>&1 && \
	     slang -f $(SLANG_ARGS) $$files --top $$top >> $$log 2>&1; then \
	    echo "PASS  lint $$top"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL  lint $$top ($$log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# the gather directory's reset loops exceed read_slang's default unroll tally, so it is raised
# slang drives undriven bits with x, so they show as x constants on module-level connections
# check takes time in the square of a cell's width, and the flop arrays of the design give bitwise
# cells of up to 32,768 bits. Such cells of 256 bits or more are split into single-bit gates
# first, which keeps every driver, load and loop.
ELAB_WIDE := t:\$$mux t:\$$bwmux t:\$$demux %u %u r:WIDTH>=256 %i
ELAB_WIDE_LOGIC := t:\$$and t:\$$or t:\$$xor t:\$$xnor t:\$$not %u %u %u %u r:Y_WIDTH>=256 %i

elab:
	@mkdir -p $(BUILD)/elab; pass=0; fail=0; \
	for build in $(ELAB_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; log=$(BUILD)/elab/$$top.log; il=$(BUILD)/elab/$$top.il; \
	  files=$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $${list#-}); \
	  if ! yosys -q -l $$log -p "read_slang -D SYNTHESIS --ignore-assertions --unroll-limit=65536 $$files --top $$top; \
	      hierarchy -check -top $$top; proc; flatten; opt_clean; write_rtlil $$il; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	      simplemap $(ELAB_WIDE); simplemap $(ELAB_WIDE_LOGIC); check -assert" > /dev/null 2>&1; then \
	    echo "FAIL  elab $$top: latch, loop, multiple driver or read error ($$log)"; fail=$$((fail + 1)); \
	  elif grep -E "^  connect .*[0-9]+'[01xz]*x" $$il >> $$log; then \
	    echo "FAIL  elab $$top: undriven bits ($$log)"; fail=$$((fail + 1)); \
	  else \
	    echo "PASS  elab $$top: no latch, loop, undriven or multiply driven net"; \
	    pass=$$((pass + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

test:
	@$(PYTHON) dv/run_tests.py

test-unit:
	@[ -n "$(UNIT)" ] || { echo "usage: make test-unit UNIT=<name>"; exit 1; }
	@$(PYTHON) dv/run_tests.py --unit $(UNIT)

# performance cases, run outside CI
perf:
	@$(PYTHON) dv/run_tests.py --perf

mutants:
	@$(PYTHON) dv/mutants/run_mutants.py

model:
	@command -v rumur > /dev/null || $(SUDO) apt-get install -y rumur; \
	mkdir -p $(BUILD)/model; pass=0; fail=0; \
	for model in dv/model_check/*.m; do \
	  [ -e "$$model" ] || continue; name=$$(basename $$model .m); out=$(BUILD)/model/$$name; \
	  if rumur --threads $(MODEL_THREADS) --output $$out.c $$model > $$out.log 2>&1 && \
	     gcc -O2 -mcx16 -o $$out $$out.c -lpthread >> $$out.log 2>&1 && \
	     timeout 300 $$out >> $$out.log 2>&1; then \
	    echo "PASS  model $$name"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL  model $$name ($$out.log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# synthesis of one module through the reference flow, reporting setup slack at the slow corner;
# PARAMS="Name value ..." overrides top-level parameters; the block array does not map flat in
# reasonable time, so it is built bottom-up by its own script
SYNTH_DIR = $(abspath $(BUILD)/synth-$(TOP))
# a module without a list of its own takes the list that names its file
SYNTH_SOURCE = $(firstword $(wildcard rtl/*/$(TOP).sv))
SYNTH_OWNER = $(if $(SYNTH_SOURCE),$(shell grep -l -x -F '$(SYNTH_SOURCE)' rtl/*/*.f))
SYNTH_LIST = $(if $(filter irz_spgemm_top,$(TOP)),$(TOP_LIST),$(firstword $(wildcard rtl/$(TOP).f rtl/*/$(TOP).f) $(SYNTH_OWNER)))

synth:
	@[ -n "$(TOP)" ] || { echo "usage: make synth TOP=<module>"; exit 1; }
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
ifneq ($(filter irz_block_array irz_block_unit,$(TOP)),)
	@BUILD=$(abspath $(BUILD)) syn/arith/block_array.sh
else
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)
	@[ -n "$(SYNTH_LIST)" ] || { echo "no file list holds $(TOP)"; exit 1; }
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $(SYNTH_LIST))"; \
	$(MAKE) -C $(FLOW_HOME) WORK_HOME=$(SYNTH_DIR) DESIGN_CONFIG=$(abspath syn/config.mk) \
	  IRZ_ROOT=$(CURDIR) IRZ_TOP=$(TOP) IRZ_VERILOG_FILES="$$files" VERILOG_TOP_PARAMS="$(PARAMS)" synth \
	  > $(SYNTH_DIR)/flow.log 2>&1 || { tail -30 $(SYNTH_DIR)/flow.log; exit 1; }; \
	$(MAKE) -s -C $(FLOW_HOME) WORK_HOME=$(SYNTH_DIR) DESIGN_CONFIG=$(abspath syn/config.mk) \
	  IRZ_ROOT=$(CURDIR) IRZ_TOP=$(TOP) IRZ_VERILOG_FILES="$$files" CORNERS=WC \
	  RUN_SCRIPT=$(abspath syn/report_slack.tcl) run > $(SYNTH_DIR)/slack.log 2>&1; \
	grep -A1 "setup slack" $(SYNTH_DIR)/slack.log; grep -E "^tns" $(SYNTH_DIR)/slack.log; \
	grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$$|Chip area" $(SYNTH_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt | tail -2
endif

clean:
	rm -rf $(BUILD)
