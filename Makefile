# ============================================================================
# Makefile : lint, test, elab, synth and layout of Chambal-PCU
# ============================================================================

PYTHON       ?= python3
TOP          := chb_top
FILELIST     := rtl/chb.f
BUILD        := build
TEST_DIR     := $(BUILD)/test
SIM           = SIM_JOBS=$(SIM_JOBS) $(PYTHON) dv/sim.py $(if $(TESTCASE),--testcase $(TESTCASE)) \
                $(if $(RTL_ROOT),--rtl-root $(RTL_ROOT)) \
                $(if $(filter 1,$(RTL_COVERAGE)),--coverage)
SIM_JOBS     ?= 4
RTL_COVERAGE ?= 0
export TMPDIR := /tmp

PKG          := rtl/chb_pkg.sv

# ============================================================================
# Unit and top-level testbenches
# ============================================================================
UNIT_BENCHES  := bench-regs bench-power bench-limit bench-epoch bench-margin bench-droop bench-thermal \
                 bench-conv bench-activity bench-lns bench-dvfs bench-telemetry bench-ram
TOP_BENCHES   := top-control top-epoch top-loop top-telemetry top-seed5 top-commit top-spec top-edges \
                 top-soak-light top-soak-storm top-review top-storage top-cores top-core-power
TOP_CONTROL   := dv/tests/test_regs.py dv/tests/test_reset.py dv/tests/test_fast_path.py \
                 dv/tests/test_dvfs.py dv/tests/test_power.py dv/tests/test_publish.py
TOP_EPOCH     := dv/tests/test_limit.py dv/tests/test_limit_law.py
TOP_LOOP      := dv/tests/test_closed_loop.py
TOP_TELEMETRY := dv/tests/test_telemetry.py
TOP_SEED5     := dv/tests/test_reset.py dv/tests/test_regs.py
TOP_COMMIT    := dv/tests/test_dvfs_commit.py
TOP_SPEC      := dv/tests/test_spec_fast.py dv/tests/test_spec_dvfs.py dv/tests/test_spec_power.py \
                 dv/tests/test_window_settings.py
TOP_EDGES     := dv/tests/test_spec_edges.py
TOP_SOAK      := dv/tests/test_soak.py
TOP_REVIEW    := dv/tests/test_review_cases.py
TOP_STORAGE   := dv/tests/test_storage.py
TOP_CORES     := dv/tests/test_core_rails.py
TOP_CURRENT   := dv/tests/test_core_power.py

BENCH_DIRS    := $(subst -,_,$(TOP_BENCHES)) $(patsubst bench-%,%,$(UNIT_BENCHES))

.PHONY: all lint format test elab coverage synth synth-units grt pnr gate gate-x gate-test tables formal \
        mutants clean top-soak $(UNIT_BENCHES) $(TOP_BENCHES)

REGS_RTL := $(PKG) rtl/chb_clock_gate.sv rtl/chb_ram_1r1w.sv rtl/chb_apb_slave.sv \
            rtl/chb_regs_decode.sv rtl/chb_regs_settings.sv rtl/chb_regs_events.sv \
            rtl/chb_regs_setfile.sv rtl/chb_regs_trims.sv rtl/chb_regs_files.sv rtl/chb_regs_codes.sv \
            rtl/chb_regs.sv

LIMIT_RTL := rtl/chb_ram_1r1w.sv rtl/chb_limit_seq.sv rtl/chb_limit_store.sv rtl/chb_limit_law.sv rtl/chb_limit_ctrl.sv

ARITH_RTL := rtl/chb_arb_fixed.sv rtl/chb_full_adder.sv rtl/chb_lns_tables.sv rtl/chb_lns_unit.sv \
             rtl/chb_log_table.sv rtl/chb_log_conv.sv rtl/chb_alog_table.sv rtl/chb_alog_conv.sv

bench-power:
	$(SIM) --top chb_power_seq --sources $(PKG) rtl/chb_clock_gate.sv rtl/chb_ram_1r1w.sv \
	  rtl/chb_power_conv.sv rtl/chb_power_store.sv rtl/chb_power_seq.sv \
	  --tests dv/unit/power/test_power_seq.py --build $(TEST_DIR)/power

bench-limit:
	$(SIM) --top chb_limit_ctrl --sources $(PKG) rtl/chb_clock_gate.sv $(LIMIT_RTL) \
	  --tests dv/unit/limit/test_limit_ctrl.py --build $(TEST_DIR)/limit

bench-epoch:
	$(SIM) --top epoch_harness --sources $(PKG) rtl/chb_clock_gate.sv $(ARITH_RTL) \
	  rtl/chb_power_conv.sv rtl/chb_power_store.sv rtl/chb_power_seq.sv $(LIMIT_RTL) \
	  dv/unit/limit/epoch_harness.sv \
	  --tests dv/unit/limit/test_epoch_path.py --build $(TEST_DIR)/epoch

bench-margin bench-droop bench-thermal: bench-%:
	$(SIM) --top chb_$(subst margin,margin_agg,$(subst droop,droop_seq,$*)) \
	  --sources $(PKG) rtl/chb_clock_gate.sv rtl/chb_$(subst margin,margin_agg,$(subst droop,droop_seq,$*)).sv \
	  --tests dv/unit/fastpath/test_$(subst margin,margin_agg,$(subst droop,droop_seq,$*)).py \
	  --build $(TEST_DIR)/$*

bench-conv:
	$(SIM) --top conv_harness --sources $(PKG) rtl/chb_log_table.sv rtl/chb_log_conv.sv \
	  rtl/chb_alog_table.sv rtl/chb_alog_conv.sv dv/unit/conv/conv_harness.sv \
	  --tests dv/unit/conv/test_conv.py --build $(TEST_DIR)/conv

bench-activity:
	$(SIM) --top activity_harness --sources $(PKG) rtl/chb_full_adder.sv rtl/chb_ripple_adder.sv \
	  rtl/chb_ram_1r1w.sv rtl/chb_activity_acc.sv dv/unit/activity/activity_harness.sv \
	  --tests dv/unit/activity/test_activity.py \
	  --build $(TEST_DIR)/activity

bench-lns:
	$(SIM) --top chb_lns_unit --sources $(PKG) rtl/chb_full_adder.sv rtl/chb_lns_tables.sv \
	  rtl/chb_lns_unit.sv --tests dv/unit/lns/test_lns_unit.py --build $(TEST_DIR)/lns

top-control:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_CONTROL) --build $(TEST_DIR)/top_control

# LOOP_LIMIT_SHORT, LOOP_LIMIT_LONG (W), LOOP_ALPHA_SHORT, LOOP_ALPHA_LONG (1/4 or 0.25),
# LOOP_GAIN_COEF and LOOP_GAIN_SHIFT run ClosedLoopStepTest away from its firmware choices
LOOP_ARGS = $(strip $(if $(LOOP_LIMIT_SHORT),+loop_limit_short=$(LOOP_LIMIT_SHORT)) \
              $(if $(LOOP_LIMIT_LONG),+loop_limit_long=$(LOOP_LIMIT_LONG)) \
              $(if $(LOOP_ALPHA_SHORT),+loop_alpha_short=$(LOOP_ALPHA_SHORT)) \
              $(if $(LOOP_ALPHA_LONG),+loop_alpha_long=$(LOOP_ALPHA_LONG)) \
              $(if $(LOOP_GAIN_COEF),+loop_gain_coef=$(LOOP_GAIN_COEF)) \
              $(if $(LOOP_GAIN_SHIFT),+loop_gain_shift=$(LOOP_GAIN_SHIFT)))

# The limit request handshake is forceable, so a test can starve the limit stage into an overrun
top-epoch:
	$(SIM) --top $(TOP) --sources $(FILELIST) dv/tb/limit_abort.vlt --tests $(TOP_EPOCH) \
	  --build $(TEST_DIR)/top_epoch

# The closed-loop tests are a bench of their own, so make test runs them beside the limit tests
top-loop:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_LOOP) --build $(TEST_DIR)/top_loop \
	  $(if $(LOOP_ARGS),--plusargs $(LOOP_ARGS))

# Seed 5 randomizes a rising clock edge into time zero, ahead of any testbench drive
top-seed5:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_SEED5) --seed 5 --build $(TEST_DIR)/top_seed5

top-telemetry:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_TELEMETRY) --build $(TEST_DIR)/top_telemetry

top-commit:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_COMMIT) --build $(TEST_DIR)/top_commit

top-spec:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_SPEC) --build $(TEST_DIR)/top_spec

top-edges:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_EDGES) --build $(TEST_DIR)/top_edges

# SOAK_SEED and SOAK_EPOCHS run the soak away from its two named seeds. Each profile
# is a bench of its own, so that the two run in parallel under make test.
SOAK_ARGS = $(strip $(if $(SOAK_SEED),+soak_seed=$(SOAK_SEED)) $(if $(SOAK_EPOCHS),+soak_epochs=$(SOAK_EPOCHS)))

top-soak: top-soak-light top-soak-storm

top-soak-light: override TESTCASE := SoakLight
top-soak-storm: override TESTCASE := SoakStorm

top-soak-light top-soak-storm:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_SOAK) --build $(TEST_DIR)/$(subst -,_,$@) \
	  $(if $(SOAK_ARGS),--plusargs $(SOAK_ARGS))

top-review:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_REVIEW) --build $(TEST_DIR)/top_review

top-storage:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_STORAGE) --build $(TEST_DIR)/top_storage

top-cores:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_CORES) --build $(TEST_DIR)/top_cores

top-core-power:
	$(SIM) --top $(TOP) --sources $(FILELIST) --tests $(TOP_CURRENT) --build $(TEST_DIR)/top_core_power

DVFS_RTL := $(PKG) rtl/chb_sync.sv rtl/chb_clock_gate.sv rtl/chb_dvfs_core_rails.sv rtl/chb_dvfs_seq.sv

# The second run builds the two-cluster, two-core size of the formal proof
bench-dvfs:
	$(SIM) --top chb_dvfs_harness --sources $(DVFS_RTL) dv/unit/dvfs/harness.sv \
	  --tests dv/unit/dvfs/test_dvfs.py --build $(TEST_DIR)/dvfs
	$(SIM) --top chb_dvfs_harness --define CHB_DVFS_SMALL --sources $(DVFS_RTL) dv/unit/dvfs/harness.sv \
	  --tests dv/unit/dvfs/test_dvfs_small.py --build $(TEST_DIR)/dvfs/small

bench-telemetry:
	$(SIM) --top chb_telemetry --sources $(PKG) rtl/chb_clock_gate.sv rtl/chb_ram_1r1w.sv \
	  rtl/chb_telemetry.sv --tests dv/unit/telemetry/test_telemetry.py --build $(TEST_DIR)/telemetry

# The X rule needs a four-state simulator. Icarus cannot parse the wrapper's
# concurrent assertions, so its build takes a copy without them, and the
# same-word assertion is checked in the Verilator build.

bench-ram:
	$(SIM) --top chb_ram_1r1w --sources rtl/chb_ram_1r1w.sv --tests dv/unit/ram/test_ram.py \
	  --build $(TEST_DIR)/ram
	-$(SIM) --top chb_ram_1r1w --sources rtl/chb_ram_1r1w.sv --tests dv/unit/ram/test_ram_collision.py \
	  --build $(TEST_DIR)/ram/collision > $(TEST_DIR)/ram/collision.log 2>&1
	$(PYTHON) dv/unit/ram/expect_stop.py $(TEST_DIR)/ram/collision.log $(TEST_DIR)/ram/collision/results.xml \
	  chb_ram_1r1w.a_no_read_during_write
	$(SIM) --simulator icarus --top chb_ram_1r1w --sources rtl/chb_ram_1r1w.sv --tests dv/unit/ram/test_ram.py \
	  --build $(TEST_DIR)/ram/icarus

bench-regs:
	$(SIM) --top chb_regs_harness --sources $(REGS_RTL) dv/unit/regs/harness.sv \
	  --tests dv/unit/regs/test_regs.py --build $(TEST_DIR)/regs

all: lint test elab

# ============================================================================
# Lint and format
# ============================================================================
RTL_SOURCES  := $(wildcard rtl/*.sv)
FORMAT_FLAGS := rtl/verible.flags

# Verible takes several files only with --inplace, which --verify keeps from writing
lint: tables
	$(PYTHON) sw/gen_chb_regs.py --check
	$(PYTHON) dv/gate/gate_settings.py --check
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(FILELIST)
	verilator --lint-only -Wall --top-module $(TOP) -DSYNTHESIS rtl/lint.vlt -f $(FILELIST)
	slang --quiet --top $(TOP) -f $(FILELIST)
	slang --quiet --top $(TOP) -DSYNTHESIS -f $(FILELIST)
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify --inplace $(RTL_SOURCES)

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

# ============================================================================
# Elaboration checks
# ============================================================================
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# ============================================================================
# Tests
# ============================================================================
# Benches are built with line, branch and cover point counters for make coverage
test: tables
	$(PYTHON) dv/summary_cases.py
	@rm -rf $(TEST_DIR)/*/results.xml $(TEST_DIR)/*/*/results.xml $(TEST_DIR)/*/coverage.dat
	-$(MAKE) --no-print-directory -k -j8 RTL_COVERAGE=1 $(TOP_BENCHES) $(UNIT_BENCHES)
	$(PYTHON) dv/summary.py $(TEST_DIR) dv/known_failures.txt $(BENCH_DIRS)

# ============================================================================
# Coverage of the last make test
# ============================================================================
COVERAGE_MIN := 90

coverage:
	$(PYTHON) dv/coverage.py $(TEST_DIR) dv/coverage_waivers.txt $(COVERAGE_MIN) $(BENCH_DIRS)

# ============================================================================
# Formal proofs
# ============================================================================
# Every listed proof must end in PASS; sby returns nonzero on FAIL, UNKNOWN,
# TIMEOUT and ERROR, so an undecided proof fails the target
PROOFS := fastpath:prove fastpath:bmc dvfs:prove dvfs:drain

formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for item in $(PROOFS); do \
	  proof=$${item%%:*}; task=$${item##*:}; \
	  (cd dv/formal/$$proof && sby -f -d $(CURDIR)/$(BUILD)/formal/$${proof}_$$task $$proof.sby $$task \
	    > $(CURDIR)/$(BUILD)/formal/$${proof}_$$task.log 2>&1) \
	    || { tail -20 $(BUILD)/formal/$${proof}_$$task.log; exit 1; }; \
	  grep -h "DONE" $(BUILD)/formal/$${proof}_$$task.log; \
	done

mutants:
	$(PYTHON) dv/mutants/run.py dv/mutants/mutants.tsv

tables:
	$(PYTHON) rtl/gen/table_bits.py

# ============================================================================
# Synthesis and layout (outside CI)
# ============================================================================
FLOW_MAKE  := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk CHB_ROOT=$(CURDIR)
FLOW_FLAT  := $(FLOW_MAKE) WORK_HOME=$(CURDIR)/$(BUILD)/flow
FLOW_UNITS := $(FLOW_MAKE) WORK_HOME=$(CURDIR)/$(BUILD)/flow_units SYNTH_HIERARCHICAL=1

SYNTH_NETLIST := $(BUILD)/flow/results/asap7/chambal/base/1_2_yosys.v

# Flat synthesis is the figure of record; timing is reported on its netlist
synth:
	$(FLOW_FLAT) synth
	@for corner in WC BC; do \
	  STA_LIBS="$$($(FLOW_FLAT) -s --no-print-directory print-$${corner}_LIB_FILES | sed 's/^.*_LIB_FILES: //')" \
	  STA_NETLIST=$(SYNTH_NETLIST) STA_SDC=syn/constraint.sdc STA_CORNER=$$corner \
	  sta -no_splash -exit syn/sta.tcl 2>&1 | grep -v '^Warning'; \
	done | tee $(BUILD)/flow/sta_synth.log
	$(PYTHON) syn/synth_report.py flat $(BUILD)/flow $(BUILD)/flow/sta_synth.log

# Hierarchical synthesis, for the cells and flops per unit only
synth-units:
	$(FLOW_UNITS) synth
	$(PYTHON) syn/synth_report.py units $(BUILD)/flow_units

# Layout up to global routing with its hold repair, which takes about 80 minutes
grt:
	$(FLOW_FLAT) grt
	$(FLOW_FLAT) run RUN_SCRIPT=$(CURDIR)/syn/grt_timing.tcl | tee $(BUILD)/flow/grt_timing.log

ROUTED_NETLIST := $(BUILD)/flow/results/asap7/chambal/base/6_final.v
ROUTED_SPEF    := $(BUILD)/flow/results/asap7/chambal/base/6_final.spef

pnr:
	$(FLOW_FLAT)
	@for corner in WC BC; do \
	  STA_LIBS="$$($(FLOW_FLAT) -s --no-print-directory print-$${corner}_LIB_FILES | sed 's/^.*_LIB_FILES: //')" \
	  STA_NETLIST=$(ROUTED_NETLIST) STA_SPEF=$(ROUTED_SPEF) STA_SDC=syn/constraint.sdc \
	  STA_CORNER=$$corner sta -no_splash -exit syn/sta.tcl 2>&1 | grep -v '^Warning'; \
	done > $(BUILD)/flow/sta_routed.log
	$(PYTHON) syn/pnr_report.py $(BUILD)/flow $(BUILD)/flow/sta_routed.log

# ============================================================================
# Gate-level simulation of the netlist (outside CI)
# ============================================================================
NETLIST    ?= $(SYNTH_NETLIST)
CELL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELLS      := $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
GATE_TEST  ?= dv/tests/test_fast_path.py
GATE_CASE  ?= EmergencyEveryChannel
GATE_DIR   := $(BUILD)/gate/$(basename $(notdir $(NETLIST)))
GATE_PLAN  := dv/tests/cases/gate_settings.txt
# The netlist instantiates the register file macro, and the platform's model
# of it ORs written data into the word
GATE_RAM   := dv/gate/fakeregfile_32x46.v

gate: gate-x gate-test

# Icarus prints "sorry" for the ifnone paths of the flop models. The runs are
# zero-delay, so the specify blocks are not used.
gate-x: $(NETLIST)
	@test -f $(CELL_DIR)/empty.v || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 -o $(GATE_DIR)/x_check.vvp -s chb_gate_tb dv/gate/chb_gate_tb.sv $(NETLIST) $(GATE_RAM) \
	  $(CELLS)
	vvp -n $(GATE_DIR)/x_check.vvp > $(GATE_DIR)/x_reset.log 2>&1; reset=$$?; \
	  cat $(GATE_DIR)/x_reset.log; \
	  vvp -n $(GATE_DIR)/x_check.vvp +settings=$(GATE_PLAN) > $(GATE_DIR)/x_programmed.log 2>&1; \
	  programmed=$$?; cat $(GATE_DIR)/x_programmed.log; \
	  test $$reset -eq 0 && grep -q "^chb_gate_tb: PASS" $(GATE_DIR)/x_reset.log && \
	  test $$programmed -eq 0 && grep -q "^chb_gate_tb: PASS" $(GATE_DIR)/x_programmed.log

# Zero-delay functional run of one top-level test, with every flop starting at X
gate-test: $(NETLIST)
	@test -f $(CELL_DIR)/empty.v || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	SIM_JOBS=$(SIM_JOBS) $(PYTHON) dv/sim.py --simulator icarus --top $(TOP) \
	  --sources $(NETLIST) $(GATE_RAM) $(CELLS) --tests $(GATE_TEST) --testcase $(GATE_CASE) \
	  --build $(GATE_DIR)/test

clean:
	rm -rf $(BUILD)
