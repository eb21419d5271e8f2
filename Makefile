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

.PHONY: help lint elab test test-unit regress perf coverage mutants model synth sta-top pnr gate gate-synth gate-reset gate-test clean

help:
	@echo "targets: lint elab test test-unit UNIT=<name> regress perf coverage mutants model synth TOP=<module> sta-top pnr [UNIT=<name>] gate gate-synth gate-reset gate-test clean"

# each shipped build is linted by its own target, so make runs them side by side
# every rtl source must also be unchanged by verible's default format; verible exits 0 on a file it
# cannot parse, so anything it prints to stderr fails the file too
LINT_JOBS ?= $(shell nproc)
LINT_TOPS := $(foreach b,$(LINT_BUILDS),$(firstword $(subst :, ,$(b))))
lint_list = $(lastword $(subst :, ,$(filter $(1):%,$(LINT_BUILDS))))

lint:
	@mkdir -p $(BUILD)/lint; rm -f $(BUILD)/lint/*.result
	@$(MAKE) -s -k -j $(LINT_JOBS) $(addprefix lint-one-,$(LINT_TOPS)) > /dev/null 2>&1; \
	pass=0; fail=0; \
	for top in $(LINT_TOPS); do \
	  if grep -q PASS $(BUILD)/lint/$$top.result 2> /dev/null; then \
	    echo "PASS  lint $$top"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL  lint $$top ($(BUILD)/lint/$$top.log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	if ! command -v verible-verilog-format > /dev/null; then \
	  echo "FAIL  lint format (verible-verilog-format not found)"; fail=$$((fail + 1)); \
	else \
	  unformatted=$$(for file in $$(find rtl -name '*.sv' | sort); do \
	    verible-verilog-format --verify $$file > /dev/null 2> $(BUILD)/lint/format.err && \
	      [ ! -s $(BUILD)/lint/format.err ] || echo $$file; \
	  done); \
	  if [ -z "$$unformatted" ]; then \
	    echo "PASS  lint format"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL  lint format ("$$unformatted")"; fail=$$((fail + 1)); \
	  fi; \
	fi; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

lint-one-%:
	@list=$(call lint_list,$*); log=$(BUILD)/lint/$*.log; \
	files=$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $${list#-}); \
	if verilator -Wall --lint-only $(VLT) $$files --top-module $* > $$log 2>&1 && \
	   slang -f $(SLANG_ARGS) $$files --top $* >> $$log 2>&1; then \
	  echo PASS > $(BUILD)/lint/$*.result; \
	else \
	  echo FAIL > $(BUILD)/lint/$*.result; \
	fi

# the reset loops of the larger flop arrays exceed read_slang's default unroll tally, so it is raised
# read_slang keeps one module per instance, so check runs module by module and never holds the
# whole design at once
# slang drives undriven bits with x, so they show as x constants on module-level connections, on
# the ports of instances and on buffer inputs
# an instance input left open is a port missing from its cell, which check cannot see without a
# flat netlist, so the netlist is searched for it
ELAB_READ := read_slang --keep-hierarchy -D SYNTHESIS --ignore-assertions --unroll-limit=65536
ELAB_SCRIPT := rtl/lint/elab.ys
ELAB_UNDRIVEN := /^  cell / { watched = $$2 == "$$buf" || $$2 !~ /^\$$/ } \
                 /^  connect / || (watched && /^    connect /)
ELAB_OPEN := FNR == NR { if (/^module /) module = $$2; \
                         if (/^  wire .*input [0-9]+ /) inputs[module] = inputs[module] " " $$NF; next } \
             /^  cell / && $$2 !~ /^\$$/ { type = $$2; name = $$3; split("", connected) } \
             /^    connect / { connected[$$2] = 1 } \
             /^  end/ && type != "" { count = split(inputs[type], ports, " "); \
                                      for (i = 1; i <= count; i++) \
                                        if (!(ports[i] in connected)) print "open input " ports[i] " of " name; \
                                      type = "" }

elab:
	@mkdir -p $(BUILD)/elab; pass=0; fail=0; \
	for build in $(ELAB_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; log=$(BUILD)/elab/$$top.log; il=$(BUILD)/elab/$$top.il; \
	  files=$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $${list#-}); \
	  if ! yosys -q -l $$log -p "$(ELAB_READ) $$files --top $$top; hierarchy -check -top $$top; \
	      proc -noopt; write_rtlil $$il; script $(ELAB_SCRIPT)" > /dev/null 2>&1; then \
	    echo "FAIL  elab $$top: latch, loop, multiple driver, undriven net or read error ($$log)"; \
	    fail=$$((fail + 1)); \
	  elif awk '$(ELAB_UNDRIVEN)' $$il | grep -E "[0-9]+'[01xz]*x" >> $$log; then \
	    echo "FAIL  elab $$top: undriven bits ($$log)"; fail=$$((fail + 1)); \
	  elif awk '$(ELAB_OPEN)' $$il $$il | grep . >> $$log; then \
	    echo "FAIL  elab $$top: open instance inputs ($$log)"; fail=$$((fail + 1)); \
	  else \
	    echo "PASS  elab $$top: no latch, loop, undriven or multiply driven net"; \
	    pass=$$((pass + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# unit tests, model self-check and the top-level tests of dv/tests/ci_tests.txt, with the three
# performance targets; the run also leaves the coverage files that make coverage reads
test:
	@$(PYTHON) dv/run_tests.py --coverage

test-unit:
	@[ -n "$(UNIT)" ] || { echo "usage: make test-unit UNIT=<name>"; exit 1; }
	@$(PYTHON) dv/run_tests.py --unit $(UNIT)

# the other top-level tests and the reduced configuration, run outside CI
regress:
	@$(PYTHON) dv/run_tests.py --regress

# the other performance cases, run outside CI
perf:
	@$(PYTHON) dv/run_tests.py --perf

# figures of the coverage files that the last make test left
coverage:
	@$(PYTHON) dv/coverage.py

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

# proofs of dv/formal/*/*.sby, two at a time; a proof that does not finish in FORMAL_TIMEOUT
# seconds fails
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 240
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*/*.sby)))

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*.result
	@$(MAKE) -s -k -j $(FORMAL_JOBS) $(addprefix formal-one-,$(FORMAL_PROOFS)) > /dev/null 2>&1; \
	pass=0; fail=0; \
	for name in $(FORMAL_PROOFS); do \
	  if grep -q PASS $(BUILD)/formal/$$name.result 2> /dev/null; then \
	    echo "PASS  formal $$name"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL  formal $$name ($(BUILD)/formal/$$name.log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

formal-one-%:
	@sby=$$(ls dv/formal/*/$*.sby); log=$(BUILD)/formal/$*.log; \
	if timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* $$sby > $$log 2>&1 && \
	   grep -q "DONE (PASS" $$log; then \
	  echo PASS > $(BUILD)/formal/$*.result; \
	else \
	  echo FAIL > $(BUILD)/formal/$*.result; \
	fi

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

# layout of every unit at irz_pkg::IrzLayoutCfg, one run after another, smallest unit first; a unit
# is named by its module without the irz_ prefix, PNR_TOP_<unit> names a module whose name differs,
# and PNR_BLOCKS_<unit> lists the children that are laid out first and then placed in the unit as
# macros, from the abstract (lef and liberty at WC and BC) that each block run writes at its end;
# slang takes the struct parameter Cfg from the top-level override, and a module without Cfg ignores it
PNR_CFG ?= irz_pkg::IrzLayoutCfg
PNR_CORES ?= 3
PNR_UNITS := glue spmm_src out_value_queue out_asm wr_engine_port wr_engine \
             spmv_idx_buf spmv_unit_issue spmv_unit \
             cmd_queue cmd_check cmd_proc \
             spmm_gather_pack_row spmm_gather_pack_emit spmm_gather_addr spmm_gather \
             gemm_feed_job_queue gemm_feed_member gemm_feed \
             bcache_tags bcache_deliver bcache_data bcache \
             spmv_gather_bank spmv_gather_group spmv_gather \
             gemm_scan_win gemm_scan_req gemm_scan_tag gemm_scan_walk gemm_scan_idx \
             gemm_scan_bfetch_rowptr gemm_scan_bfetch_colidx gemm_scan_bfetch_fill \
             gemm_merge_load gemm_merge_out gemm_merge_walk gemm_merge_emit gemm_merge_rows \
             meta_rowptr meta_colidx meta_fetch \
             mac_int8 fma_fp32 fma_fp64 vec_int8_lane vec_dot vec_unit block_stage_delay block_unit \
             accum_ram accum_unit accum_drain accum \
             scale_int8 spmm_out_pack_row spmm_out_read_c_row spmm_out_read_c_walk \
             spmv_scale spmv_ywrite scale \
             convert_bcsr_lane convert_bcsr_rowptr convert_bcsr_merge convert_bcsr_write convert_bcsr_wport \
             convert_csr_pack convert_csr_core convert \
             rd_engine_port rd_engine_client rd_engine
PNR_BLOCKS_out_asm := out_value_queue
PNR_BLOCKS_wr_engine := wr_engine_port
PNR_BLOCKS_spmv_unit := spmv_idx_buf spmv_unit_issue
PNR_BLOCKS_cmd_proc := cmd_queue cmd_check
PNR_BLOCKS_spmm_gather := spmm_gather_pack_row spmm_gather_pack_emit spmm_gather_addr
PNR_BLOCKS_gemm_feed := gemm_feed_job_queue gemm_feed_member
PNR_BLOCKS_bcache := bcache_tags bcache_deliver bcache_data
PNR_BLOCKS_spmv_gather := spmv_gather_bank spmv_gather_group
PNR_BLOCKS_meta_fetch := gemm_scan_win gemm_scan_req gemm_scan_tag gemm_scan_walk gemm_scan_idx \
                         gemm_scan_bfetch_rowptr gemm_scan_bfetch_colidx gemm_scan_bfetch_fill \
                         gemm_merge_load gemm_merge_out gemm_merge_walk gemm_merge_emit gemm_merge_rows \
                         meta_rowptr meta_colidx
PNR_BLOCKS_accum := accum_ram accum_unit accum_drain
PNR_BLOCKS_scale := fma_fp32 fma_fp64 scale_int8 spmm_out_pack_row spmm_out_read_c_row spmm_out_read_c_walk \
                    spmv_scale spmv_ywrite
PNR_BLOCKS_vec_unit := fma_fp32 fma_fp64 vec_dot vec_int8_lane
PNR_BLOCKS_block_unit := fma_fp32 fma_fp64 mac_int8 block_stage_delay
PNR_BLOCKS_block_array := block_unit block_issue block_group_slice
PNR_BLOCKS_convert := convert_bcsr_lane convert_bcsr_rowptr convert_bcsr_merge convert_bcsr_write \
                      convert_bcsr_wport convert_csr_pack convert_csr_core meta_rowptr
PNR_BLOCKS_rd_engine := rd_engine_port rd_engine_client
PNR_BLOCKS_spmv_path := spmv_unit spmv_gather scale
PNR_BLOCKS_spgemm_top := cmd_proc rd_engine wr_engine meta_fetch bcache gemm_feed accum out_asm \
                         spmv_path block_array spmm_src spmm_gather convert vec_unit
PNR_BLOCK_UNITS := $(sort $(foreach blocks,$(filter PNR_BLOCKS_%,$(.VARIABLES)),$($(blocks))))

pnr_top = $(or $(PNR_TOP_$(1)),irz_$(1))
pnr_list = $(or $(PNR_LIST_$(1)),$(firstword $(wildcard rtl/*/$(call pnr_top,$(1)).f) \
             $(shell grep -l -x -F '$(wildcard rtl/*/$(call pnr_top,$(1)).sv)' rtl/common.f rtl/*/*.f)))
pnr_result = $(abspath $(BUILD)/pnr-$(1))/results/asap7/$(call pnr_top,$(1))/base
pnr_block_files = $(foreach block,$(PNR_BLOCKS_$(1)),$(call pnr_result,$(block))/$(call pnr_top,$(block))$(2))

# each level of blocks takes the next routing layer up: a run without blocks routes up to M6 under
# the platform grid, the top up to M9, and every other run one layer below its parent, so that the
# parent crosses it on the layers above; a run's own blocks sit one or more layers lower, and its
# grid (syn/pdn_parent.tcl) adds straps from M7 up to its top layer, which carries its power pins
PNR_PARENTS = $(patsubst PNR_BLOCKS_%,%,$(filter PNR_BLOCKS_%,$(.VARIABLES)))
pnr_parent = $(firstword $(foreach parent,$(PNR_PARENTS),$(if $(filter $(1),$(PNR_BLOCKS_$(parent))),$(parent))))
pnr_below = $(if $(filter M9,$(1)),M8,$(if $(filter M8,$(1)),M7,M6))
pnr_layer = $(or $(PNR_LAYER_$(1)),$(if $(PNR_BLOCKS_$(1)),$(if $(call pnr_parent,$(1)),$(call pnr_below,$(call pnr_layer,$(call pnr_parent,$(1)))),M9),M6))

# a parent keeps a channel of twice the halo between its blocks (syn/floorplan_parent.tcl sizes its
# core), because its nets reach pins on every side of them
PNR_HALO ?= 15 15
pnr_block_args = MAX_ROUTING_LAYER=$(call pnr_layer,$(1)) \
  $(if $(PNR_BLOCKS_$(1)),PDN_TCL=$(abspath syn/pdn_parent.tcl) PRE_FLOORPLAN_TCL=$(abspath syn/floorplan_parent.tcl) \
    MACRO_PLACE_HALO="$(PNR_HALO)" \
    IRZ_BLOCK_LEFS="$(call pnr_block_files,$(1),.lef)" IRZ_BLOCK_WC_LIBS="$(call pnr_block_files,$(1),_WC.lib)" \
    IRZ_BLOCK_BC_LIBS="$(call pnr_block_files,$(1),_BC.lib)" IRZ_BLOCK_GDS="$(foreach block,$(PNR_BLOCKS_$(1)),$(call pnr_result,$(block))/6_final.gds)")
pnr_flow = $(MAKE) -C $(FLOW_HOME) WORK_HOME=$(abspath $(BUILD)/pnr-$(1)) DESIGN_CONFIG=$(abspath syn/config.mk) \
           IRZ_ROOT=$(CURDIR) IRZ_TOP=$(call pnr_top,$(1)) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_$(1)) \
           $(call pnr_block_args,$(1)) VERILOG_TOP_PARAMS="Cfg $(PNR_CFG) $(PNR_PARAMS_$(1))"

# the banks of the gather cache are flop rams of 2,048 bits, and its groups are set by the parent
PNR_TOP_spmv_gather_bank := irz_ram_sp
PNR_PARAMS_spmv_gather_bank := Width 128 Depth 16
PNR_PARAMS_spmv_gather_group := GroupSets 4

# the 32 rams of the accumulator are flop rams of 8 x 512 bits, the packer rows of the scaling stage
# hold six beats and its row tags are 37 bits wide
PNR_TOP_accum_ram := irz_ram_1r1w
PNR_PARAMS_accum_ram := Width 512 Depth 8
PNR_PARAMS_spmm_out_pack_row := RowDepth 6
PNR_PARAMS_spmv_scale := TagW 37

# a four-entry register array of 1,089 bits is over the flow's limit for inferred memories
PNR_FLOW_out_value_queue := SYNTH_MEMORY_MAX_BITS=8192

# a run brings every bit of its ports out as a pin; these runs place their pins one track apart
# instead of two, because the die edge at 40% cannot hold them otherwise
PNR_PINS := PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"
# the 14 register file macros of the write port left 946 global routing overflows at 40% with
# routing up to M5, so the port takes 30% and wider macro halos; hold repair keeps a margin, because
# routing left -4.0 ps at BC on the write data of a register file, whose hold time is 50 ps; with
# halos of 4 um two macros 8 um apart left the rows between them without an M5 strap, so the power
# grid check failed on their cells, and halos of 6 um keep every gap wide enough for one
PNR_FLOW_wr_engine_port := $(PNR_PINS) CORE_UTILIZATION=30 MACRO_PLACE_HALO="6 6" HOLD_SLACK_MARGIN=10
# detailed routing of the write engine was ended by the memory limit at 12.3 GB, a fifth of the way
# through its first pass, beside another layout; the router's memory grows with its threads
PNR_FLOW_wr_engine := $(PNR_PINS) NUM_CORES=2
# the core of the command processor, sized for its 17 blocks and their halos, is larger than the
# write engine's, so it is routed on two threads for the same reason
PNR_FLOW_cmd_proc := NUM_CORES=2
PNR_FLOW_cmd_queue := $(PNR_PINS)
PNR_FLOW_spmv_unit_issue := $(PNR_PINS)
PNR_FLOW_spmm_gather_pack_emit := $(PNR_PINS)
PNR_FLOW_gemm_feed_job_queue := $(PNR_PINS)
PNR_FLOW_bcache_deliver := $(PNR_PINS)
# an accumulator unit brings out 7,245 port bits from 3,050 um2 of cells, which the die edge at 40%
# cannot hold even one track apart
PNR_FLOW_accum_unit := $(PNR_PINS) CORE_UTILIZATION=25
# hold at BC on the read address of a register file macro of the row queues needs the margin that
# the earlier layout of this stage took
PNR_FLOW_spmv_scale := HOLD_SLACK_MARGIN=5
PNR_FLOW_block_stage_delay := $(PNR_PINS)
# a read client brings all 16 reorder banks in, 9,014 pins on 2,554 um2 of cells, so its die is sized
# by the pins
PNR_FLOW_rd_engine_client := $(PNR_PINS) CORE_UTILIZATION=15
PNR_FLOW_rd_engine_port := $(PNR_PINS)

# the top's own run holds its glue alone: every unit is cut out in synthesis (syn/glue_ports.tcl)
# and its links become ports of the run, so the run routes up to the top's layer with no blocks;
# its 3,894 cells bring out 5,267 ports, which take a die edge of about 100 um a side
PNR_TOP_glue := irz_spgemm_top
PNR_LIST_glue := rtl/irz_spgemm.f
PNR_LAYER_glue := M9
PNR_FLOW_glue := $(PNR_PINS) CORE_UTILIZATION=3 SYNTH_CANONICALIZE_TCL=$(abspath syn/glue_ports.tcl) \
  IRZ_GLUE_UNITS="$(addprefix irz_,$(PNR_BLOCKS_spgemm_top))"

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) -s pnr-one-$$unit || echo "FAIL  pnr $$unit ($(BUILD)/pnr-$$unit/flow.log)"; \
	done
	@$(PYTHON) syn/pnr_table.py $(addprefix $(BUILD)/pnr-,$(or $(UNIT),$(PNR_UNITS)))

# a run is valid while its digest matches the tree: the sources of its file list, its parameters,
# flow settings and blocks, syn/config.mk and syn/constraint.sdc (syn/pnr_table.py compares them)
pnr_inputs = Cfg $(PNR_CFG) $(PNR_PARAMS_$(1)) $(subst $(CURDIR)/,,$(PNR_FLOW_$(1))) \
             $(call pnr_layer,$(1)) $(PNR_BLOCKS_$(1)) $(if $(PNR_BLOCKS_$(1)),$(PNR_HALO))

pnr-digest-%:
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $(call pnr_list,$*))"; \
	{ echo '$(call pnr_inputs,$*)'; sha256sum $$files syn/config.mk syn/constraint.sdc | sed 's| $(CURDIR)/| |'; } | \
	  sha256sum | cut -d ' ' -f 1

# a block ends with its abstract, which its parent reads
pnr-one-%:
	@[ -n "$(call pnr_list,$*)" ] || { echo "no file list holds $(call pnr_top,$*)"; exit 1; }
	@for file in $(call pnr_block_files,$*,.lef); do \
	  [ -s $$file ] || { echo "block abstract $$file is missing, lay out the block first"; exit 1; }; \
	done
	@rm -rf $(BUILD)/pnr-$*; mkdir -p $(BUILD)/pnr-$*
	@$(MAKE) -s --no-print-directory pnr-digest-$* > $(BUILD)/pnr-$*/inputs.sha256
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $(call pnr_list,$*))"; \
	$(call pnr_flow,$*) IRZ_VERILOG_FILES="$$files" > $(BUILD)/pnr-$*/flow.log 2>&1 && \
	$(call pnr_flow,$*) IRZ_VERILOG_FILES="$$files" RUN_SCRIPT=$(abspath syn/pnr_report.tcl) run \
	  > $(BUILD)/pnr-$*/pnr.rpt 2>&1 && \
	if [ -n "$(filter $*,$(PNR_BLOCK_UNITS))" ]; then \
	  $(call pnr_flow,$*) IRZ_VERILOG_FILES="$$files" do-generate_abstract > $(BUILD)/pnr-$*/abstract.log 2>&1; \
	fi

# reruns flow targets in the folder of one run, for example STAGE="do-3_3_place_gp do-5_1_grt"
pnr-stage-%:
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f $(call pnr_list,$*))"; \
	$(call pnr_flow,$*) IRZ_VERILOG_FILES="$$files" $(STAGE)

# gate-level checks of irz_spgemm_top at the reduced configuration; the block array stays RTL,
# because its four block units map to about 5.4 million cells, and the netlist names its black box
# irz_gate_array, the module that unpacks its flat ports
# dv/gate/synth.sh synthesizes the top in parts, GATE_SYNTH_JOBS at a time, because one yosys run
# maps its modules one after another and the parts take about 4,200 s of cpu time together
# both simulators read the netlist with every cell replaced by its liberty function
# (dv/gate/cells.py), which takes half the memory of one module per cell in icarus
GATE_DIR = $(abspath $(BUILD)/pnr-gate)
GATE_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_MACROS = $(wildcard dv/unit/common_macros/fake*.sv)
GATE_TEST ?= spmv_hand_fp32_4x4
GATE_JOBS ?= 1
# the icarus compile of the reset check takes about 11 GB, and verilator about 8 GB to convert
# irz_scale, the largest part
GATE_MEMORY ?= 16777216
GATE_ARRAY_SED = -e '/^ *irz_block_array \#(/,/^ *) u_block_array (/c\  irz_gate_array u_block_array (' \
  -e 's/^\( *\)irz_block_array /\1irz_gate_array /'

gate: gate-synth
	@$(MAKE) -s -k gate-reset gate-test

gate-synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR); mkdir -p $(GATE_DIR)
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f rtl/irz_spgemm.f) $(abspath dv/gate/irz_gate_top.sv)"; \
	dv/gate/synth.sh $(GATE_DIR) $(GATE_DIR)/synth.v $$files > $(GATE_DIR)/synth.log 2>&1 || \
	  { echo "FAIL  gate synthesis ($(GATE_DIR)/synth.log)"; exit 1; }
	@awk '{ sub("cells=", "", $$3); cells += $$3 } END { print "PASS  gate synthesis, " cells " cells" }' $(GATE_DIR)/parts.txt
	@sed $(GATE_ARRAY_SED) $(GATE_DIR)/synth.v > $(GATE_DIR)/netlist.v

# timing of the whole top at the reduced configuration, with the layout flow's sdc at the slow corner:
# the parts of make gate keep the units as hierarchy, and the block array enters as the timing model
# that syn/arith/block_array.sh writes from its own synthesis, because its four block units map to
# about 5.4 million cells; STA_REUSE=1 keeps the netlists that are already built
STA_DIR = $(abspath $(BUILD)/sta-top)
STA_FLOW_LIBS = $(shell $(MAKE) -s -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) IRZ_ROOT=$(CURDIR) \
  IRZ_TOP=irz_gate_top print-LIB_FILES 2> /dev/null | sed -n 's/^LIB_FILES: //p')

sta-top:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(STA_DIR) $(GATE_DIR)
	@if [ -z "$(STA_REUSE)" ] || [ ! -s $(GATE_DIR)/synth.v ]; then \
	  rm -f $(GATE_DIR)/parts.txt; \
	  files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f rtl/irz_spgemm.f) $(abspath dv/gate/irz_gate_top.sv)"; \
	  dv/gate/synth.sh $(GATE_DIR) $(GATE_DIR)/synth.v $$files > $(GATE_DIR)/synth.log 2>&1 || \
	    { echo "FAIL  sta-top synthesis of the parts ($(GATE_DIR)/synth.log)"; exit 1; }; \
	fi
	@BUILD=$(abspath $(BUILD)) REUSE=$(STA_REUSE) syn/arith/block_array.sh > $(STA_DIR)/array.log 2>&1 && \
	  [ -s $(abspath $(BUILD))/arith-synth/irz_block_array.lib ] || \
	  { echo "FAIL  sta-top block array model ($(STA_DIR)/array.log)"; exit 1; }
	@LIB_FILES="$(STA_FLOW_LIBS)" syn/sta_top.sh $(GATE_DIR) $(abspath $(BUILD))/arith-synth/irz_block_array.lib \
	  $(STA_DIR) > $(STA_DIR)/summary.txt 2>&1; status=$$?; \
	cat $(STA_DIR)/summary.txt; \
	slack=$$(sed -n 's/^worst slack \([^ ]*\) ps.*/\1/p' $(STA_DIR)/summary.txt); \
	if [ $$status -eq 0 ] && [ -n "$$slack" ]; then echo "PASS  sta-top (worst slack $$slack ps)"; \
	elif [ -n "$$slack" ]; then echo "FAIL  sta-top (worst slack $$slack ps)"; exit 1; \
	else echo "FAIL  sta-top (report incomplete, $(STA_DIR))"; exit 1; fi

# the reset check simulates in icarus only the cells and instances that can reach a control output
# through any number of cycles (dv/gate/cone.py), because the whole netlist needs more memory than
# the machine has; icarus reads the block array as the word-level verilog that yosys writes from
# its rtl, and every step runs under GATE_MEMORY kB of virtual memory; each combinational cell
# becomes a user-defined primitive, which takes icarus about 0.6 times the memory of an assignment
GATE_CONTROL = irq_o,rd_ar_valid_o,rd_r_ready_o,wr_aw_valid_o,wr_w_valid_o,wr_b_ready_o,pready_o,pslverr_o

gate-reset:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@[ -s $(GATE_DIR)/netlist.v ] || { echo "FAIL  gate reset (no gate netlist)"; exit 1; }
	@ulimit -v $(GATE_MEMORY); \
	$(PYTHON) dv/gate/cone.py $(GATE_DIR)/netlist.v $(GATE_DIR)/reset_netlist.v irz_gate_top $(GATE_CONTROL) \
	  --libs $(GATE_LIBS) --boxes dv/gate/irz_gate_array.sv $(GATE_MACROS) > $(GATE_DIR)/cone.log 2>&1 && \
	$(PYTHON) dv/gate/cells.py --primitives $(GATE_DIR)/reset_netlist.v $(GATE_DIR)/reset_gates.v $(GATE_LIBS) >> $(GATE_DIR)/cone.log 2>&1 || \
	  { echo "FAIL  gate reset ($(GATE_DIR)/cone.log)"; exit 1; }
	@files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f rtl/arith/irz_block_array.f) dv/gate/irz_gate_array.sv"; \
	yosys -q -l $(GATE_DIR)/array.log -p "$(ELAB_READ) $$files --top irz_gate_array; proc; opt_clean; bwmuxmap; \
	  write_verilog -noattr $(GATE_DIR)/array.v" > /dev/null 2>&1 || { echo "FAIL  gate reset ($(GATE_DIR)/array.log)"; exit 1; }
	@ulimit -v $(GATE_MEMORY); \
	iverilog -g2012 -o $(GATE_DIR)/reset.vvp -s irz_gate_reset_tb $(GATE_DIR)/reset_gates.v $(GATE_DIR)/array.v \
	  $(GATE_MACROS) dv/gate/irz_gate_reset_tb.v > $(GATE_DIR)/reset.log 2>&1 && \
	vvp -n $(GATE_DIR)/reset.vvp >> $(GATE_DIR)/reset.log 2>&1; \
	if grep -qx PASS $(GATE_DIR)/reset.log && ! grep -q FAIL $(GATE_DIR)/reset.log; then echo "PASS  gate reset"; \
	else echo "FAIL  gate reset ($(GATE_DIR)/reset.log)"; exit 1; fi

# verilator builds every part that holds no other part as a library of its own (--lib-create), from
# that part's netlist alone, so that no step reads the whole netlist; the wrapper module of a library
# takes the name of its part, and the test build links the libraries to the gates of the two parts
# that hold others, the rtl of the block array and the testbench
GATE_OUTER = irz_gate_top irz_spmv_path
GATE_LEAVES = $(filter-out $(GATE_OUTER),$(shell awk '{ print $$2 }' $(GATE_DIR)/parts.txt 2> /dev/null))
GATE_VERILATOR = verilator -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --preproc-token-limit 1000000 --output-split 20000
gate_netlist = $(GATE_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

gate-lib-%:
	@[ -s $(call gate_netlist,$*) ] || { echo "FAIL  gate library $* (no netlist)"; exit 1; }
	@lib=$(GATE_DIR)/lib/$*; \
	if [ ! $$lib/lib$*.a -nt $(call gate_netlist,$*) ] || [ dv/gate/cells.py -nt $$lib/lib$*.a ]; then \
	  rm -rf $$lib; mkdir -p $$lib; ulimit -v $(GATE_MEMORY); \
	  { $(PYTHON) dv/gate/cells.py $(call gate_netlist,$*) $$lib/gates.v $(GATE_LIBS) && \
	    $(GATE_VERILATOR) --cc --build --lib-create $* --top-module $* --Mdir $$lib \
	      -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $$lib/gates.v $(GATE_MACROS); } > $$lib.log 2>&1 || \
	  { rm -f $$lib/lib$*.a; echo "FAIL  gate library $* ($$lib.log)"; exit 1; }; \
	fi

gate-test:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@grep -qE '^$(GATE_TEST)( |$$)' dv/tests/top_tests.txt || { echo "no test $(GATE_TEST)"; exit 1; }
	@[ -n "$(GATE_LEAVES)" ] || { echo "FAIL  gate test $(GATE_TEST) (no gate netlist)"; exit 1; }
	@$(MAKE) -s -k -j $(GATE_JOBS) $(addprefix gate-lib-,$(GATE_LEAVES)) || \
	  { echo "FAIL  gate test $(GATE_TEST) (part libraries)"; exit 1; }
	@mkdir -p $(GATE_DIR)/test; \
	sed $(GATE_ARRAY_SED) $(foreach part,$(GATE_OUTER),$(call gate_netlist,$(part))) > $(GATE_DIR)/test/outer.v; \
	line="$$(grep -E '^$(GATE_TEST)( |$$)' dv/tests/top_tests.txt)"; \
	files="$$($(PYTHON) dv/run_tests.py --list-files rtl/common.f rtl/arith/irz_block_array.f dv/gate/files.f)"; \
	ulimit -v $(GATE_MEMORY); \
	{ $(PYTHON) dv/gate/cells.py $(GATE_DIR)/test/outer.v $(GATE_DIR)/test/gates.v $(GATE_LIBS) && \
	  $(GATE_VERILATOR) --binary --timing -j $(GATE_JOBS) --top-module irz_gate_tb --Mdir $(GATE_DIR)/test \
	    -o irz_gate_tb -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $(GATE_DIR)/test/gates.v \
	    $(foreach part,$(GATE_LEAVES),$(GATE_DIR)/lib/$(part)/$(part).sv $(GATE_DIR)/lib/$(part)/lib$(part).a) \
	    $(GATE_MACROS) $$files; } > $(GATE_DIR)/test_build.log 2>&1 || \
	  { echo "FAIL  gate test build ($(GATE_DIR)/test_build.log)"; exit 1; }; \
	$(GATE_DIR)/test/irz_gate_tb +verilator+rand+reset+2 $${line#* } > $(GATE_DIR)/test.log 2>&1; \
	if [ "$$(grep -v '^- \|^$$' $(GATE_DIR)/test.log | tail -1)" = PASS ]; then echo "PASS  gate test $(GATE_TEST)"; \
	else echo "FAIL  gate test $(GATE_TEST) ($(GATE_DIR)/test.log)"; exit 1; fi

clean:
	rm -rf $(BUILD)
