# =============================================================================
# Makefile : lint, test, elab and mutants for Schedar-TSN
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
VFLAGS    := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -j $(JOBS) \
             -CFLAGS "$(COPT) -march=x86-64" --output-split 20000 \
             -MAKEFLAGS "OBJCACHE=$(OBJCACHE)"
TOP_zone     := sdr_switch_zone
TOP_backbone := sdr_switch_backbone

.PHONY: all lint test elab mutants model formal synth clean reconfig

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/sdr_$*.f --top-module $(TOP_$*)
	$(SLANG) -q -f rtl/sdr_$*.f --top $(TOP_$*)

# ============================================================================
# Tests
# ============================================================================

# The sdr_frer bench builds once its unit exists; until then its list lines fail.
FRER_TB   := $(if $(wildcard rtl/sdr_frer.sv),$(BUILD)/tb_frer/Vsdr_frer_tb)
FRER_RTL  := $(if $(wildcard rtl/sdr_frer.f),-f rtl/sdr_frer.f,rtl/sdr_pkg.sv \
             $(filter-out rtl/sdr_pkg.sv,$(wildcard rtl/sdr_fifo.sv rtl/sdr_stage_fifo.sv rtl/sdr_ram_*.sv rtl/sdr_frer*.sv)))

# every testbench binary that the test list runs, one line per bench
TEST_BINS := $(BUILD)/tb_zone/Vsdr_tb_top $(BUILD)/tb_backbone/Vsdr_tb_top
TEST_BINS += $(BUILD)/tb_buf/Vsdr_buf_tb
TEST_BINS += $(BUILD)/tb_sched/Vsdr_sched_tb
TEST_BINS += $(BUILD)/tb_egress/Vsdr_egress_tb
TEST_BINS += $(BUILD)/tb_gcl/Vsdr_gcl_tb
TEST_BINS += $(BUILD)/tb_psfp/Vsdr_psfp_tb
TEST_BINS += $(BUILD)/tb_cnt/Vsdr_cnt_tb
TEST_BINS += $(BUILD)/tb_regs/Vsdr_regs_tb
TEST_BINS += $(FRER_TB)

test: $(TEST_BINS)
	scripts/run_tests $(BUILD) $(JOBS) dv/tests/list.txt

# 1,000 random commits under full traffic in each build, outside CI
RECONFIG_COMMITS ?= 1000

reconfig: $(BUILD)/tb_zone/Vsdr_tb_top $(BUILD)/tb_backbone/Vsdr_tb_top
	mkdir -p $(BUILD)/logs
	for build in $(BUILDS); do \
	  $(BUILD)/tb_$$build/Vsdr_tb_top +test=reconfig +seed=1 +commits=$(RECONFIG_COMMITS) \
	    +verilator+seed+1 +verilator+rand+reset+2 >$(BUILD)/logs/reconfig_$$build.log 2>&1; \
	  grep -E '^(FIGURE|TEST|ERROR)' $(BUILD)/logs/reconfig_$$build.log; \
	done
	! grep -L '^TEST PASSED' $(addprefix $(BUILD)/logs/reconfig_,$(addsuffix .log,$(BUILDS))) | grep .

$(BUILD)/tb_zone/Vsdr_tb_top: rtl/*.sv rtl/macros/*.sv dv/tb/*.sv dv/tb/*.svh dv/frer/*_pkg.sv rtl/sdr_zone.f dv/tb/sdr_tb.f
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_zone --top-module sdr_tb_top \
	  -f rtl/sdr_zone.f $(TB_FILES) -o Vsdr_tb_top

$(BUILD)/tb_backbone/Vsdr_tb_top: rtl/*.sv rtl/macros/*.sv dv/tb/*.sv dv/tb/*.svh dv/frer/*_pkg.sv rtl/sdr_backbone.f dv/tb/sdr_tb.f
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) +define+SDR_TB_BACKBONE --Mdir $(BUILD)/tb_backbone \
	  --top-module sdr_tb_top -f rtl/sdr_backbone.f $(TB_FILES) -o Vsdr_tb_top

$(BUILD)/tb_buf/Vsdr_buf_tb: rtl/*.sv rtl/macros/*.sv dv/models/*.sv dv/buf/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) +define+SDR_RAM_MACROS --Mdir $(BUILD)/tb_buf --top-module sdr_buf_tb \
	  -f rtl/sdr_buf.f dv/models/*.sv $(shell cat dv/buf/sdr_buf_tb.f 2>/dev/null) -o Vsdr_buf_tb

$(BUILD)/tb_egress/Vsdr_egress_tb: rtl/*.sv dv/egress/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_egress --top-module sdr_egress_tb \
	  -f rtl/sdr_egress.f $(shell cat dv/egress/sdr_egress_tb.f 2>/dev/null) -o Vsdr_egress_tb

$(BUILD)/tb_frer/Vsdr_frer_tb: rtl/*.sv dv/frer/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_frer --top-module sdr_frer_tb \
	  $(FRER_RTL) $(shell cat dv/frer/sdr_frer_tb.f 2>/dev/null) -o Vsdr_frer_tb

$(BUILD)/tb_sched/Vsdr_sched_tb: rtl/*.sv dv/sched/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_sched --top-module sdr_sched_tb \
	  -f rtl/sdr_sched.f $(shell cat dv/sched/sdr_sched_tb.f 2>/dev/null) -o Vsdr_sched_tb

$(BUILD)/tb_psfp/Vsdr_psfp_tb: rtl/*.sv rtl/macros/*.sv dv/psfp/*.sv dv/psfp/sdr_psfp_tb.f
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_psfp --top-module sdr_psfp_tb \
	  -f dv/psfp/sdr_psfp_tb.f -o Vsdr_psfp_tb

$(BUILD)/tb_gcl/Vsdr_gcl_tb: rtl/*.sv rtl/sdr_gcl.f dv/gcl/*.sv dv/gcl/*.svh dv/gcl/sdr_gcl_tb.f
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_gcl --top-module sdr_gcl_tb \
	  -f rtl/sdr_gcl.f $(shell cat dv/gcl/sdr_gcl_tb.f 2>/dev/null) -o Vsdr_gcl_tb
$(BUILD)/tb_cnt/Vsdr_cnt_tb: rtl/*.sv rtl/macros/*.sv dv/models/*.sv dv/cnt/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) +define+SDR_RAM_MACROS --Mdir $(BUILD)/tb_cnt --top-module sdr_cnt_tb \
	  -f rtl/sdr_regs_cnt.f dv/models/*.sv $(shell cat dv/cnt/sdr_cnt_tb.f 2>/dev/null) -o Vsdr_cnt_tb

$(BUILD)/tb_regs/Vsdr_regs_tb: rtl/*.sv dv/regs/*.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/tb_regs --top-module sdr_regs_tb \
	  -f rtl/sdr_regs.f $(shell cat dv/regs/sdr_regs_tb.f 2>/dev/null) -o Vsdr_regs_tb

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
# Line and branch coverage (not part of CI)
# ============================================================================

COV_BUILD   := $(BUILD)/cov
COV_BENCHES := zone buf egress sched gcl psfp cnt regs frer
COV_VFLAGS  := $(VFLAGS) --coverage-line --coverage-user
# zone tests to run, all of them when empty; unit lines always run in full
COV_ZONE    ?=
COV_TIMEOUT ?= 3600

COV_BINS := $(COV_BUILD)/tb_zone/Vsdr_tb_top \
            $(foreach bench,$(filter-out zone frer,$(COV_BENCHES)),$(COV_BUILD)/tb_$(bench)/Vsdr_$(bench)_tb) \
            $(if $(FRER_TB),$(COV_BUILD)/tb_frer/Vsdr_frer_tb)

.PHONY: coverage coverage-bins

# The bench rules above build the coverage binaries under their own folder.
coverage-bins:
	$(MAKE) BUILD=$(COV_BUILD) VFLAGS='$(COV_VFLAGS)' $(COV_BINS)

coverage: coverage-bins
	mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/logs
	rm -f $(COV_BUILD)/dat/*.dat $(COV_BUILD)/logs/*.log
	awk -v benches='$(COV_BENCHES)' -v zone='$(COV_ZONE)' \
	  'BEGIN { split(benches, b); for (i in b) keep[b[i]] = 1; \
	           count = split(zone, z); for (i in z) pick[z[i]] = 1 } \
	   /^[ \t]*(#|$$)/ { next } \
	   keep[$$1] && ($$1 != "zone" || count == 0 || pick[$$2])' \
	  dv/tests/list.txt >$(COV_BUILD)/list.txt
	xargs -P $(JOBS) -L 1 sh -c ' \
	  case $$0 in zone) exe=tb_zone/Vsdr_tb_top ;; *) exe=tb_$$0/Vsdr_$$0_tb ;; esac; \
	  run=$${0}_$${1}_$$2; \
	  timeout $(COV_TIMEOUT) $(COV_BUILD)/$$exe +test=$$1 +seed=$$2 +verilator+seed+$$2 \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COV_BUILD)/dat/$$run.dat \
	    >$(COV_BUILD)/logs/$$run.log 2>&1; \
	  echo exit=$$? >>$(COV_BUILD)/logs/$$run.log' <$(COV_BUILD)/list.txt
	scripts/coverage_report $(COV_BUILD) $(COV_BUILD)/list.txt

# ============================================================================
# Synthesis and pre-placement timing (not part of CI)
# ============================================================================

SYN_BUILD ?= zone
SYN_TOP   ?= sdr_switch_$(SYN_BUILD)
SYN_WORK  ?= $(abspath $(BUILD))/syn
SYN_CORES ?= $(JOBS)
ORFS      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             BUILD=$(SYN_BUILD) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) \
             NUM_CORES=$(SYN_CORES)

synth:
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	scripts/syn_report $(SYN_WORK) $(SYN_TOP)

clean:
	rm -rf $(BUILD)
