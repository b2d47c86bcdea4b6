# =============================================================================
# Makefile : lint, test, elab, formal, mutants and coverage for Schedar-TSN
# =============================================================================

BUILD     ?= build
COPT      ?= -O1
JOBS      ?= $(shell nproc)
BUILDS    := zone backbone
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

TB_FILES  := $(shell cat dv/tb/sdr_tb.f 2>/dev/null)
# one compiler cache for the main builds and every mutant copy
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR
OBJCACHE  := $(shell command -v ccache)
VFLAGS    := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -CFLAGS "-march=x86-64" \
             --output-split 20000
# Code that runs once (initialization, coverage point setup) is compiled at
# -O0, because the coverage setup of a top-level bench is one function with
# tens of thousands of calls that takes gcc far longer than it ever runs.
CXXFLAGS_MAKE  = OBJCACHE=$(OBJCACHE) OPT_FAST=$(COPT) OPT_GLOBAL=$(COPT) OPT_SLOW=-O0
TOP_zone     := sdr_switch_zone
TOP_backbone := sdr_switch_backbone

.PHONY: all lint test elab mutants model formal synth clean reconfig coverage

all: lint test elab

.DELETE_ON_ERROR:

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/sdr_$*.f --top-module $(TOP_$*)
	$(SLANG) -q -f rtl/sdr_$*.f --top $(TOP_$*)

# ============================================================================
# Testbenches
# ============================================================================

# Every bench is built once, with line, branch and covergroup coverage, and
# both the test list and the coverage report use these binaries. Each bench is
# verilated into its own folder, and one make with JOBS slots compiles the C++
# of all of them, so the long files of one bench overlap with the others.
TB_VFLAGS := $(VFLAGS) --coverage-line --coverage-user dv/coverage.vlt

BENCHES   := zone backbone buf sched egress gcl psfp cnt regs frer
bench_exe  = $(BUILD)/tb_$(1)/$(if $(filter zone backbone,$(1)),Vsdr_tb_top,Vsdr_$(1)_tb)
TEST_BINS := $(foreach bench,$(BENCHES),$(call bench_exe,$(bench)))
TB_DEPS   := dv/coverage.vlt

.PHONY: benches runs coverage

benches:
	+$(MAKE) -j$(JOBS) $(TEST_BINS)

$(TEST_BINS): %: %.mk
	+$(MAKE) -C $(dir $@) -f $(notdir $@).mk $(CXXFLAGS_MAKE) $(notdir $@)

$(BUILD)/tb_zone/Vsdr_tb_top.mk: rtl/*.sv rtl/macros/*.sv dv/tb/*.sv dv/tb/*.svh dv/frer/*_pkg.sv rtl/sdr_zone.f dv/tb/sdr_tb.f $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_zone --top-module sdr_tb_top \
	  -f rtl/sdr_zone.f $(TB_FILES) -o Vsdr_tb_top

$(BUILD)/tb_backbone/Vsdr_tb_top.mk: rtl/*.sv rtl/macros/*.sv dv/tb/*.sv dv/tb/*.svh dv/frer/*_pkg.sv rtl/sdr_backbone.f dv/tb/sdr_tb.f $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) +define+SDR_TB_BACKBONE --Mdir $(BUILD)/tb_backbone \
	  --top-module sdr_tb_top -f rtl/sdr_backbone.f $(TB_FILES) -o Vsdr_tb_top

$(BUILD)/tb_buf/Vsdr_buf_tb.mk: rtl/*.sv rtl/macros/*.sv dv/models/*.sv dv/buf/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) +define+SDR_RAM_MACROS --Mdir $(BUILD)/tb_buf --top-module sdr_buf_tb \
	  -f rtl/sdr_buf.f dv/models/*.sv $(shell cat dv/buf/sdr_buf_tb.f 2>/dev/null) -o Vsdr_buf_tb

$(BUILD)/tb_egress/Vsdr_egress_tb.mk: rtl/*.sv dv/egress/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_egress --top-module sdr_egress_tb \
	  -f rtl/sdr_egress.f $(shell cat dv/egress/sdr_egress_tb.f 2>/dev/null) -o Vsdr_egress_tb

$(BUILD)/tb_frer/Vsdr_frer_tb.mk: rtl/*.sv dv/frer/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_frer --top-module sdr_frer_tb \
	  -f rtl/sdr_frer.f $(shell cat dv/frer/sdr_frer_tb.f 2>/dev/null) -o Vsdr_frer_tb

$(BUILD)/tb_sched/Vsdr_sched_tb.mk: rtl/*.sv dv/sched/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_sched --top-module sdr_sched_tb \
	  -f rtl/sdr_sched.f $(shell cat dv/sched/sdr_sched_tb.f 2>/dev/null) -o Vsdr_sched_tb

$(BUILD)/tb_psfp/Vsdr_psfp_tb.mk: rtl/*.sv rtl/macros/*.sv dv/psfp/*.sv dv/psfp/sdr_psfp_tb.f $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_psfp --top-module sdr_psfp_tb \
	  -f dv/psfp/sdr_psfp_tb.f -o Vsdr_psfp_tb

$(BUILD)/tb_gcl/Vsdr_gcl_tb.mk: rtl/*.sv rtl/sdr_gcl.f dv/gcl/*.sv dv/gcl/*.svh dv/gcl/sdr_gcl_tb.f $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_gcl --top-module sdr_gcl_tb \
	  -f rtl/sdr_gcl.f $(shell cat dv/gcl/sdr_gcl_tb.f 2>/dev/null) -o Vsdr_gcl_tb

$(BUILD)/tb_cnt/Vsdr_cnt_tb.mk: rtl/*.sv rtl/macros/*.sv dv/models/*.sv dv/cnt/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) +define+SDR_RAM_MACROS --Mdir $(BUILD)/tb_cnt --top-module sdr_cnt_tb \
	  -f rtl/sdr_regs_cnt.f dv/models/*.sv $(shell cat dv/cnt/sdr_cnt_tb.f 2>/dev/null) -o Vsdr_cnt_tb

$(BUILD)/tb_regs/Vsdr_regs_tb.mk: rtl/*.sv dv/regs/*.sv $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(BUILD)/tb_regs --top-module sdr_regs_tb \
	  -f rtl/sdr_regs.f $(shell cat dv/regs/sdr_regs_tb.f 2>/dev/null) -o Vsdr_regs_tb

# ============================================================================
# Tests and coverage
# ============================================================================

# The list runs once per make call, so "make test coverage" reports both from
# the same runs.
runs: benches
	scripts/run_tests run $(BUILD) $(JOBS) dv/tests/list.txt

test: runs
	scripts/run_tests report $(BUILD) dv/tests/list.txt

coverage: runs
	scripts/coverage_report $(BUILD)

# 1,000 random commits under full traffic, three seeds in each build, JOBS
# runs at a time, outside CI
RECONFIG_COMMITS ?= 1000
RECONFIG_SEEDS   ?= 1 2 3
RECONFIG_RUNS    := $(foreach build,$(BUILDS),$(addprefix $(build):,$(RECONFIG_SEEDS)))

reconfig:
	+$(MAKE) -j$(JOBS) $(BUILD)/tb_zone/Vsdr_tb_top $(BUILD)/tb_backbone/Vsdr_tb_top
	mkdir -p $(BUILD)/logs
	rm -f $(BUILD)/logs/reconfig_*.log
	printf '%s\n' $(RECONFIG_RUNS) | xargs -P $(JOBS) -I{} sh -c ' \
	  run={}; build=$${run%%:*}; seed=$${run#*:}; \
	  $(BUILD)/tb_$$build/Vsdr_tb_top +test=reconfig +seed=$$seed +commits=$(RECONFIG_COMMITS) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 \
	    >$(BUILD)/logs/reconfig_$${build}_$$seed.log 2>&1; true'
	for run in $(RECONFIG_RUNS); do \
	  log=$(BUILD)/logs/reconfig_$${run%%:*}_$${run#*:}.log; \
	  grep -E '^(FIGURE reconfig_(commits|frames_checked|copies_checked)|TEST|ERROR)' $$log | head -n 12; \
	done
	! grep -L '^TEST PASSED' $(foreach run,$(RECONFIG_RUNS),$(BUILD)/logs/reconfig_$(subst :,_,$(run)).log) | grep .

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab_$*.log -c scripts/elab.tcl -- $(TOP_$*) rtl/sdr_$*.f

# ============================================================================
# Mutants
# ============================================================================

mutants:
	scripts/run_mutants $(BUILD) $(JOBS) dv/mutants/table.tsv

# ============================================================================
# Murphi models (not part of CI)
# ============================================================================

RUMUR       ?= rumur
MODELS      := frer_recovery frer_pipeline
RUMUR_FLAGS_frer_recovery := --deadlock-detection stuck

model: $(addprefix model-,$(MODELS))

model-%: dv/model/%.m
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	mkdir -p $(BUILD)/model
	$(RUMUR) --threads 1 $(RUMUR_FLAGS_$*) --output $(BUILD)/model/$*.c $<
	$(CC) -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	$(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || { tail -n 40 $(BUILD)/model/$*.log; exit 1; }
	@grep "states, " $(BUILD)/model/$*.log

# ============================================================================
# Formal proofs
# ============================================================================

SBY          ?= sby
# the longest proofs come first, so the parallel runs end together
FORMAL_TASKS := sdr_buf_alloc:cells3 sdr_buf_queue:entries3 sdr_buf_ref:once \
                sdr_buf_qfree:entries4 sdr_frer_lane:vector4 sdr_frer_lane:vector1 \
                sdr_frer_lane:match sdr_frer_lane:timeout sdr_table_mode:stage3 \
                sdr_fifo:depth4 sdr_fifo:depth3 sdr_stage_fifo:depth3 sdr_stage_fifo:depth4

# Proofs run JOBS at a time. Every one runs, and any that does not pass fails
# the target after the others have ended.
formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	mkdir -p $(BUILD)/formal
	printf '%s\n' $(FORMAL_TASKS) | xargs -P $(JOBS) -I{} sh -c ' \
	  run={}; proof=$${run%%:*}; task=$${run#*:}; dir=$(abspath $(BUILD))/formal/$${proof}_$$task; \
	  ( cd formal && TMPDIR=/tmp $(SBY) -f -d $$dir $$proof.sby $$task >/dev/null ) || \
	    { tail -n 20 $$dir/logfile.txt; exit 1; }; \
	  tail -n 1 $$dir/logfile.txt'

# ============================================================================
# Synthesis, layout and sign-off timing (not part of CI)
# ============================================================================

SYN_BUILD ?= zone
SYN_TOP   ?= sdr_switch_$(SYN_BUILD)
SYN_WORK  ?= $(abspath $(BUILD))/syn
SYN_CORES ?= $(JOBS)
ORFS      := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
SYN_ORFS  := $(ORFS) BUILD=$(SYN_BUILD) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) \
             NUM_CORES=$(SYN_CORES)

.PHONY: synth-one synth-timing $(addprefix synth-,$(BUILDS))

# Plain "make synth" runs both builds at full size, one after the other,
# and the second runs even when the first fails. Either SYN_BUILD or
# SYN_TOP on the command line selects a single run.
ifneq ($(filter command line environment,$(origin SYN_BUILD) $(origin SYN_TOP)),)
synth: synth-one
else
synth:
	+$(MAKE) -k $(addprefix synth-,$(BUILDS))
endif

$(addprefix synth-,$(BUILDS)): synth-%:
	+$(MAKE) synth SYN_BUILD=$*

synth-one:
	$(SYN_ORFS) synth
	+$(MAKE) synth-timing

# The timing report alone, on the 1_synth.odb of an earlier synth run with
# the same SYN_BUILD, SYN_TOP and BUILD
synth-timing:
	$(SYN_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	scripts/syn_report $(SYN_WORK) $(SYN_TOP)

PNR_WORK  ?= $(abspath $(BUILD))/pnr
PNR_JOBS  ?= 2
PNR_CORES ?= $(shell echo $$(( $(JOBS) / $(PNR_JOBS) > 1 ? $(JOBS) / $(PNR_JOBS) : 1 )))
LAYOUTS   := $(shell awk '!/^\#/ && NF {print $$1}' syn/layouts.txt)
layout_field = $(shell awk '!/^\#/ && $$1 == "$(1)" {print $$$(2)}' syn/layouts.txt)
layout_params = $(if $(filter-out -,$(1)),CFG sdr_layout_pkg::$(1))
PNR_ORFS   = $(ORFS) BUILD=zone WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
             DESIGN_NICKNAME=$* DESIGN_NAME=$(call layout_field,$*,2) \
             VERILOG_TOP_PARAMS="$(call layout_params,$(call layout_field,$*,3))"

.PHONY: pnr pnr-layouts $(addprefix pnr-,$(LAYOUTS))

# Every layout runs even when another fails, and the report at the end
# fails the target if any of them missed.
pnr: pnr-layouts gate-reset gate-test
	scripts/pnr_report $(PNR_WORK) syn/layouts.txt

pnr-layouts:
	-+$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(LAYOUTS))

# A layout always starts from synthesis. The flow does not track changes of
# config.mk, and a stage that fails leaves the results of an earlier run in
# place, so the old work folders are removed first. The check runs in
# "run", which returns the status of tee, so pnr_report reads the end of
# the check log rather than trusting the status.
$(addprefix pnr-,$(LAYOUTS)): pnr-%:
	rm -rf $(foreach dir,logs reports results objects,$(PNR_WORK)/$(dir)/asap7/$*) \
	  $(PNR_WORK)/$*.done
	mkdir -p $(PNR_WORK)
	$(PNR_ORFS) finish > $(PNR_WORK)/$*.log 2>&1 || { tail -n 30 $(PNR_WORK)/$*.log; exit 1; }
	touch $(PNR_WORK)/$*.done
	$(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=6_check >/dev/null 2>&1
	scripts/pnr_report $(PNR_WORK) syn/layouts.txt $*

# ============================================================================
# Gate-level checks on the synthesized netlists (not part of CI)
# ============================================================================

IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NMAC_zone     := 10
NMAC_backbone := 4
gate_netlist  = $(SYN_WORK)/results/asap7/$(TOP_$(1))/base/1_2_yosys.v

# The top-level test runs on one build only, the backbone netlist, which is
# the smaller of the two.
GATE_BUILD := backbone
GATE_TEST  := smoke
GATE_SEED  := 1
GATE_DIR    = $(BUILD)/gate
GATE_TB     = $(GATE_DIR)/tb_$(GATE_BUILD)/Vsdr_tb_top

.PHONY: gate-reset gate-test

gate-reset: $(addprefix gate-reset-,$(BUILDS))

# Flops and RAM models start at X. The compile fails on a port width that
# does not match the flat port layout of the bench.
gate-reset-%:
	@test -f $(call gate_netlist,$*) || { echo "gate-reset: no netlist $(call gate_netlist,$*) (make synth SYN_BUILD=$*)"; exit 1; }
	mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -gsupported-assertions -s sdr_gate_reset_tb -o $(GATE_DIR)/reset_$*.vvp \
	  -DSDR_GATE_TOP=$(TOP_$*) -DSDR_GATE_NMAC=$(NMAC_$*) -DSDR_GATE_BUILD='"$*"' \
	  dv/gate/sdr_gate_reset_tb.sv $(call gate_netlist,$*) dv/models/*.sv $(GATE_CELLS) \
	  >$(GATE_DIR)/reset_$*_compile.log 2>&1 || { tail -n 20 $(GATE_DIR)/reset_$*_compile.log; exit 1; }
	! grep -E 'Port .* expects|(Unknown|missing) module' $(GATE_DIR)/reset_$*_compile.log
	$(VVP) -n $(GATE_DIR)/reset_$*.vvp >$(GATE_DIR)/reset_$*.log 2>&1; true
	grep -v '^VCD\|finish called' $(GATE_DIR)/reset_$*.log
	grep -q '^$*: PASS' $(GATE_DIR)/reset_$*.log

# The bench is the top-level testbench with the netlist in place of rtl/.
# Its probes reach into RTL hierarchy that synthesis removes, so they are
# left out, and the test run here reads none of them.
GATE_TB_FILES := $(filter-out %_probe.sv,$(TB_FILES))

$(GATE_TB).mk: $(call gate_netlist,$(GATE_BUILD)) dv/tb/*.sv dv/tb/*.svh dv/models/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) -Wno-SPECIFYIGN --timescale 1ps/1ps \
	  $(if $(filter backbone,$(GATE_BUILD)),+define+SDR_TB_BACKBONE) \
	  --Mdir $(dir $@) --top-module sdr_tb_top \
	  $(filter %_pkg.sv,$(shell cat rtl/sdr_$(GATE_BUILD).f)) \
	  $(call gate_netlist,$(GATE_BUILD)) dv/models/*.sv $(GATE_CELLS) $(GATE_TB_FILES) -o Vsdr_tb_top

$(GATE_TB): %: %.mk
	+$(MAKE) -C $(dir $@) -f $(notdir $@).mk $(CXXFLAGS_MAKE) $(notdir $@)

gate-test:
	@test -f $(call gate_netlist,$(GATE_BUILD)) || { echo "gate-test: no netlist $(call gate_netlist,$(GATE_BUILD)) (make synth SYN_BUILD=$(GATE_BUILD))"; exit 1; }
	+$(MAKE) $(GATE_TB)
	$(GATE_TB) +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 >$(GATE_DIR)/test_$(GATE_TEST).log 2>&1; true
	grep -E '^(TEST|ERROR)' $(GATE_DIR)/test_$(GATE_TEST).log | head -n 20
	grep -q '^TEST PASSED' $(GATE_DIR)/test_$(GATE_TEST).log

clean:
	rm -rf $(BUILD)
