# Manresa-HN build and check targets.

TOP      := mhn_slice
RTL_F    := rtl/mhn_slice.f
RAM_F    := dv/ram/ram_models.f
BUILD    := build
export TMPDIR ?= /tmp

.PHONY: ci lint lint-verilator lint-slang elab test test-unit coverage formal model mutants mutant-proofs \
	synth synth-single synth-split synth-split-unit synth-unit synth-count synth-generic clean

# CONTINUOUS INTEGRATION
# Lint, elaboration, the unit benches, the model and testbench self-tests
# and the top-level build run side by side, and the top-level tests start as
# soon as their build is done. Both test steps run on the coverage build,
# so make coverage then merges their counters without running them again.
# The proofs run after the tests, alone, because each has a time limit.
# Each step prints its wall time, and build/ci/times.txt keeps them.
CI_DIR := $(BUILD)/ci

ci:
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/times.txt; \
	run() { start=$$(date +%s); $(MAKE) --no-print-directory "$$@" > $(CI_DIR)/$$1.log 2>&1; rc=$$?; \
		cat $(CI_DIR)/$$1.log; \
		echo "ci: $$1 $$(( $$(date +%s) - start )) s, exit $$rc" | tee -a $(CI_DIR)/times.txt; \
		return $$rc; }; \
	total=$$(date +%s); \
	run lint & lint_pid=$$!; run elab & elab_pid=$$!; run sim-build & build_pid=$$!; \
	run test-unit & unit_pid=$$!; run model-selftest & model_pid=$$!; run test-tb & tb_pid=$$!; \
	status=0; top=0; \
	if wait $$build_pid; then top=1; run formal & formal_pid=$$!; run test-top || status=1; \
	else status=1; run formal & formal_pid=$$!; fi; \
	wait $$lint_pid || status=1; wait $$elab_pid || status=1; wait $$unit_pid || status=1; \
	wait $$model_pid || status=1; wait $$tb_pid || status=1; wait $$formal_pid || status=1; \
	if [ $$top -eq 1 ]; then run coverage COVERAGE_TESTS= || status=1; \
	else status=1; echo "ci: coverage not run, because the top-level build failed" | tee -a $(CI_DIR)/times.txt; fi; \
	checks=$$status; \
	if [ $$checks -eq 0 ]; then run mutants || status=1; \
	else echo "ci: mutants not run, because lint, elab, a test or a proof failed" | tee -a $(CI_DIR)/times.txt; fi; \
	echo "ci: total $$(( $$(date +%s) - total )) s, exit $$status" | tee -a $(CI_DIR)/times.txt; \
	exit $$status

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl -f $(RTL_F) -f $(RAM_F) --top-module $(TOP)

lint-slang:
	slang -q -Irtl -f $(RTL_F) -f $(RAM_F) --top $(TOP)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# SIMULATION
include dv/sim.mk
include dv/unit/unit.mk
include dv/model/model.mk

test: test-unit test-top

# PROOFS
# make formal PROOFS="fifo_control_order" runs a subset.
formal:
	dv/formal/run_proofs.py $(PROOFS)

# COVERAGE
# Merges the counters of the last unit and top-level runs. A top-level run
# that failed is left out (dv/tests/run_tests.sh moves its counters aside).
# COVERAGE_TESTS= reports on the runs already made without running the
# tests again.
COV_DIR        := $(BUILD)/coverage
COVERAGE_TESTS ?= test

coverage: $(COVERAGE_TESTS)
	@test "$(SIM_COVERAGE)$(UNIT_COVERAGE)" = 11 || { echo "coverage needs SIM_COVERAGE=1 UNIT_COVERAGE=1" >&2; exit 1; }
	@mkdir -p $(COV_DIR)
	@ls $(UNIT_DIR)/*/coverage.dat $(SIM_COV_DIR)/top/*.dat > $(COV_DIR)/inputs.txt 2>/dev/null; \
	for unit in $(UNIT_NAMES); do \
		test -s $(UNIT_DIR)/$$unit/coverage.dat || { echo "coverage: no data from unit-$$unit" >&2; exit 1; }; \
	done; \
	grep -q '^$(SIM_COV_DIR)/top/' $(COV_DIR)/inputs.txt || { echo "coverage: no data from test-top" >&2; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/inputs.txt) > $(COV_DIR)/merge.log 2>&1 \
		|| { cat $(COV_DIR)/merge.log; exit 1; }
	@echo "coverage: $$(wc -l < $(COV_DIR)/inputs.txt) runs merged, $$(ls $(SIM_COV_DIR)/top/failed 2>/dev/null | wc -l) failed top-level runs left out"
	dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
		--rtl-list $(RTL_F) --missed $(COV_DIR)/missed.txt > $(COV_DIR)/report.txt; rc=$$?; cat $(COV_DIR)/report.txt; exit $$rc

# MODEL CHECKING (outside CI)
model:
	$(MAKE) -C dv/murphi

# SYNTHESIS AND TIMING (outside CI)
SYN_DIR  := $(BUILD)/syn
SYN_FLOW  = $(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_DIR)

SYN_LIBS = $(MAKE) -s -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	PROJECT_HOME=$(CURDIR) WORK_HOME=$(CURDIR)/$(1) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //'

# Static timing and summary of a netlist in $(1), shared by both synthesis routes.
define SYN_TIMING
	mkdir -p $(1)/sta
	SYN_LIBS="$$($(call SYN_LIBS,$(1)))" \
	SYN_NETLIST=$(CURDIR)/$(1)/results/asap7/mhn_slice/base/1_2_yosys.v \
	SYN_SDC=$(CURDIR)/syn/constraints.sdc SYN_REPORT_DIR=$(CURDIR)/$(1)/sta \
		sta -no_init -exit syn/sta.tcl > $(1)/sta/sta.log 2>&1 \
		|| { tail -20 $(1)/sta/sta.log; exit 1; }
	syn/report.sh $(1) > $(1)/summary.txt; \
		rc=$$?; cat $(1)/summary.txt; exit $$rc
endef

# make synth is the split flow below, the only route that has given a
# netlist of the whole slice on this machine. make synth-single is the flow
# in one run with the hierarchy kept, which did not finish in four attempts.
synth: synth-split

synth-single:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(SYN_DIR)
	$(SYN_FLOW) synth
	$(call SYN_TIMING,$(SYN_DIR))

# SPLIT SYNTHESIS (outside CI)
# Yosys maps the kept modules of one run one after another, so the slice in
# one flow run takes hours in ABC. make synth-split runs the flow's own
# synthesis on each listed unit alone and on the slice with those units as
# black boxes, several runs at a time, then joins the netlists and times
# them as make synth-single does. A listed unit must be instantiated exactly once
# and with its default parameters, because it is synthesized as a top.
SYN_SPLIT_DIR   := $(BUILD)/syn_split
# Longest runs first: the slice run and the first units take about half an
# hour each on a loaded machine, mhn_db_row_bits over fifty minutes.
SYN_SPLIT_UNITS ?= mhn_tracker_in mhn_db_row_bits mhn_se_jobs mhn_tracker_record \
	mhn_snoop_filter mhn_atomic_alu mhn_tracker_chain mhn_err_merge mhn_tracker_out \
	mhn_tracker_cam mhn_tracker_front mhn_tracker_reply mhn_tracker_action \
	mhn_tracker_fault mhn_mi_write mhn_tracker_wait
SYN_SPLIT_JOBS  ?= 5
SPLIT_NETLIST    = $(SYN_SPLIT_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
SPLIT_RUNS       = $(addprefix synth-split-,$(TOP) $(SYN_SPLIT_UNITS))
SPLIT_JOINED     = $(SYN_SPLIT_DIR)/results/asap7/$(TOP)/base/1_2_yosys.v
SPLIT_STAT       = $(SYN_SPLIT_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt
SPLIT_TOP_ARGS   = SYNTH_BLACKBOXES="$(SYN_SPLIT_UNITS)" \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/split_blackboxes.tcl
# A unit run is flattened before its coarse passes. Kept hierarchy makes the
# flow run its first coarse pass with resource sharing, which took over 20
# minutes on the larger units, and ABC maps a unit as one netlist either way.
SPLIT_UNIT_ARGS  = DESIGN_NAME=$* DESIGN_NICKNAME=$* SYNTH_INSBUF=0 SYNTH_HIERARCHICAL=0

.PHONY: synth-split $(SPLIT_RUNS)

synth-split:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	$(MAKE) -j$(SYN_SPLIT_JOBS) $(SPLIT_RUNS)
	mkdir -p $(dir $(SPLIT_JOINED)) $(dir $(SPLIT_STAT))
	SYN_LIBS="$$($(call SYN_LIBS,$(SYN_SPLIT_DIR)))" SYN_SPLIT_UNITS="$(SYN_SPLIT_UNITS)" \
	SYN_SPLIT_NETLISTS="$(foreach unit,$(TOP) $(SYN_SPLIT_UNITS),$(call SPLIT_NETLIST,$(unit)))" \
	SYN_NETLIST=$(SPLIT_JOINED) SYN_STAT=$(SPLIT_STAT) \
		yosys -q -l $(SYN_SPLIT_DIR)/join.log -c syn/split_join.tcl > /dev/null \
		|| { tail -20 $(SYN_SPLIT_DIR)/join.log; exit 1; }
	$(call SYN_TIMING,$(SYN_SPLIT_DIR))

# The slice run keeps the listed units as black boxes and inserts input
# buffers. The unit runs insert none, since their ports are inner nets.
$(SPLIT_RUNS): synth-split-%:
	mkdir -p $(SYN_SPLIT_DIR)/$*
	$(MAKE) -C $(SYN_SPLIT_DIR)/$* -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) \
		WORK_HOME=$(CURDIR)/$(SYN_SPLIT_DIR)/$* \
		$(if $(filter $(TOP),$*),$(SPLIT_TOP_ARGS),$(SPLIT_UNIT_ARGS)) \
		$(CURDIR)/$(call SPLIT_NETLIST,$*) > $(SYN_SPLIT_DIR)/$*.log 2>&1 \
		|| { tail -20 $(SYN_SPLIT_DIR)/$*.log; exit 1; }

# make synth-split-unit UNIT=mhn_se_jobs times the netlist that synth-split
# mapped for one unit, alone and with the constraints of make synth-unit.
SPLIT_UNIT_DIR = $(SYN_SPLIT_DIR)/$(UNIT)/unit_sta
SPLIT_UNIT_STAT = $(SYN_SPLIT_DIR)/$(UNIT)/reports/asap7/$(UNIT)/base/synth_stat.txt

synth-split-unit:
	@test -n "$(UNIT)" || { echo "UNIT is not set" >&2; exit 1; }
	@test -s $(call SPLIT_NETLIST,$(UNIT)) || { echo "no split netlist for $(UNIT)" >&2; exit 1; }
	mkdir -p $(SPLIT_UNIT_DIR)
	cp $(call SPLIT_NETLIST,$(UNIT)) $(SPLIT_UNIT_DIR)/netlist.v
	if grep -q '^=== design hierarchy ===' $(SPLIT_UNIT_STAT); then \
		sed -n '/^=== design hierarchy ===/,$$p' $(SPLIT_UNIT_STAT); \
	else cat $(SPLIT_UNIT_STAT); fi > $(SPLIT_UNIT_DIR)/stat.txt
	UNIT=$(UNIT) UNIT_OUT=$(CURDIR)/$(SPLIT_UNIT_DIR) UNIT_PERIOD=2500 \
	UNIT_LIBS="$$($(call UNIT_PRINT,WC_LIB_FILES))" \
		sta -no_init -exit syn/unit/sta.tcl > $(SPLIT_UNIT_DIR)/sta.log 2>&1 \
		|| { tail -n 20 $(SPLIT_UNIT_DIR)/sta.log; exit 1; }
	syn/unit/report.sh $(SPLIT_UNIT_DIR) > $(SPLIT_UNIT_DIR)/summary.txt; \
		rc=$$?; cat $(SPLIT_UNIT_DIR)/summary.txt; exit $$rc

# GENERIC CELL COUNT (outside CI)
# make synth-count UNIT=mhn_tracker_in counts the generic cells and flops of
# one unit with its submodules after the coarse passes (synth -noabc
# -noshare, flattened), before any mapping. Without UNIT it counts every
# unit below, two at a time, and ranks them. Each RAM macro counts as one cell.
SYN_COUNT_DIR   := $(BUILD)/syn_count
SYN_COUNT_UNITS ?= mhn_req_ingress mhn_tracker mhn_proto_engine mhn_stash_unit \
	mhn_snoop_filter mhn_ack_lane mhn_snoop_engine mhn_data_buffer mhn_mem_if \
	mhn_atomic_alu mhn_err_regs \
	mhn_tracker_cam mhn_rr_arbiter mhn_tracker_front mhn_tracker_chain \
	mhn_tracker_record mhn_tracker_wait mhn_tracker_action mhn_tracker_reply \
	mhn_tracker_in mhn_tracker_fault mhn_tracker_pace mhn_tracker_out \
	mhn_se_rsp_queue mhn_se_check mhn_se_timer mhn_se_jobs mhn_se_send \
	mhn_se_fault_queue mhn_se_class mhn_se_source mhn_se_job_read mhn_se_expiry \
	mhn_se_build_fields mhn_se_faults \
	mhn_db_din_queue mhn_db_hold mhn_db_fill mhn_db_banks mhn_db_row_bits \
	mhn_db_copy mhn_db_unexpected mhn_db_dat_out
SYN_COUNT_JOBS  ?= 2
COUNT_RUNS       = $(addprefix synth-count-,$(sort $(SYN_COUNT_UNITS) $(UNIT)))

.PHONY: $(COUNT_RUNS)

synth-count:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	$(MAKE) -j$(if $(UNIT),1,$(SYN_COUNT_JOBS)) $(addprefix synth-count-,$(or $(UNIT),$(SYN_COUNT_UNITS)))
	syn/unit/count.sh $(addprefix $(SYN_COUNT_DIR)/,$(or $(UNIT),$(SYN_COUNT_UNITS))) \
		> $(SYN_COUNT_DIR)/$(or $(UNIT),all).txt; rc=$$?; cat $(SYN_COUNT_DIR)/$(or $(UNIT),all).txt; exit $$rc

$(COUNT_RUNS): synth-count-%:
	mkdir -p $(SYN_COUNT_DIR)/$* $(SYN_UNIT_DIR)
	UNIT=$* UNIT_OUT=$(CURDIR)/$(SYN_COUNT_DIR)/$* UNIT_LIBS="$$($(call UNIT_PRINT,WC_LIB_FILES))" \
		yosys -q -l $(SYN_COUNT_DIR)/$*/yosys.log -c syn/unit/count.tcl > /dev/null \
		|| { tail -n 20 $(SYN_COUNT_DIR)/$*/yosys.log; exit 1; }

# make synth-generic UNIT=mhn_tracker_record counts one unit's generic cells
# before technology mapping.
GENERIC_OUT_DIR = $(SYN_UNIT_DIR)/$(UNIT)-generic

synth-generic:
	@test -n "$(UNIT)" || { echo "UNIT is not set" >&2; exit 1; }
	mkdir -p $(GENERIC_OUT_DIR)
	UNIT=$(UNIT) UNIT_OUT=$(CURDIR)/$(GENERIC_OUT_DIR) \
		yosys -q -l $(GENERIC_OUT_DIR)/yosys.log -c syn/unit/generic.tcl > /dev/null \
		|| { tail -n 20 $(GENERIC_OUT_DIR)/yosys.log; exit 1; }
	grep -m1 -E '^ +[0-9]+ +cells$$' $(GENERIC_OUT_DIR)/generic_stat.txt \
		|| { echo "no cell count in $(GENERIC_OUT_DIR)/generic_stat.txt" >&2; exit 1; }

clean:
	rm -rf $(BUILD)

# MUTANTS (deliberate test bugs on copies under build/mutants)
# In ci the mutants wait for lint, elab and the tests, because a kill means
# nothing until the unmutated design passes the same tests.
mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

# MUTANT PROOFS (alone; make mutants runs each as the last group of its row)
MUTANT_PROOFS ?= M05 M17

mutant-proofs:
	dv/formal/mutant_proof.py $(MUTANT_PROOFS)

# UNIT TIMING (outside CI)
# make synth-unit UNIT=mhn_err_merge times one unit with its submodules.
# UNIT_ABC=quick maps with two abc rounds instead of the flow's five, for
# units whose mapping would take too long. UNIT_BLACKBOXES lists submodules
# left out as black boxes, so that the rest of a large unit can be timed.
# Paths into and out of a black box are not timed.
SYN_UNIT_DIR := $(BUILD)/syn_unit
UNIT_FLOW  = $(MAKE) -s -C $(SYN_UNIT_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_UNIT_DIR)
UNIT_PRINT = $(UNIT_FLOW) print-$(1) | sed 's/^$(1): //'
UNIT_OUT_DIR = $(SYN_UNIT_DIR)/$(UNIT)$(if $(filter quick,$(UNIT_ABC)),-quick)$(if $(UNIT_BLACKBOXES),-boxed)

synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(UNIT)" || { echo "UNIT is not set" >&2; exit 1; }
	mkdir -p $(UNIT_OUT_DIR)
	UNIT=$(UNIT) UNIT_OUT=$(CURDIR)/$(UNIT_OUT_DIR) \
	UNIT_LIBS="$$($(call UNIT_PRINT,WC_LIB_FILES))" \
	UNIT_DFF_LIB="$$($(call UNIT_PRINT,WC_NLDM_DFF_LIB_FILE))" \
	UNIT_DONT_USE="$$($(call UNIT_PRINT,DONT_USE_CELLS))" \
	UNIT_ABC_DRIVER="$$($(call UNIT_PRINT,ABC_DRIVER_CELL))" \
	UNIT_ABC_LOAD="$$($(call UNIT_PRINT,ABC_LOAD_IN_FF))" \
	UNIT_ABC_SCRIPT="$(if $(filter quick,$(UNIT_ABC)),$(CURDIR)/syn/unit/abc_quick.script,$$($(call UNIT_PRINT,SCRIPTS_DIR))/abc_speed.script)" \
	UNIT_PERIOD=2500 UNIT_BLACKBOXES="$(UNIT_BLACKBOXES)" \
		sh -c 'yosys -q -l $$UNIT_OUT/yosys.log -c syn/unit/synth.tcl > /dev/null && \
		sta -no_init -exit syn/unit/sta.tcl > $$UNIT_OUT/sta.log 2>&1' \
		|| { tail -n 20 $(UNIT_OUT_DIR)/yosys.log $(UNIT_OUT_DIR)/sta.log; exit 1; }
	syn/unit/report.sh $(UNIT_OUT_DIR) > $(UNIT_OUT_DIR)/summary.txt; \
		rc=$$?; cat $(UNIT_OUT_DIR)/summary.txt; exit $$rc

# LAYOUT (outside CI)
# make pnr takes each unit of PNR_UNITS through the whole OpenROAD flow
# alone, from syn/config.mk and syn/constraints.sdc, then times every
# routed unit at both corners and runs the gate-level checks below. The
# slice is far too large to lay out on this machine, so only units without
# RAM macros are laid out (see doc/microarchitecture.rst).
PNR_DIR   := $(BUILD)/pnr
PNR_UNITS ?= mhn_ack_lane mhn_stash_unit mhn_proto_engine mhn_req_ingress
PNR_FLOW   = $(MAKE) -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) \
	WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) \
	SYNTH_HIERARCHICAL=0
PNR_RUNS   = $(addprefix pnr-unit-,$(PNR_UNITS))

.PHONY: pnr pnr-report pnr-gate $(PNR_RUNS)

pnr: $(PNR_RUNS)
	$(MAKE) --no-print-directory pnr-report
	$(MAKE) --no-print-directory pnr-gate
	$(MAKE) --no-print-directory pnr-gate-top SIM_COVERAGE=0

# One unit at a time, since a layout takes several GB.
$(PNR_RUNS): pnr-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	$(call PNR_FLOW,$*) finish > $(PNR_DIR)/$*/flow.log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_corners \
		> $(PNR_DIR)/$*/corners.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/corners.log; exit 1; }

pnr-report:
	syn/pnr_report.sh $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) > $(PNR_DIR)/summary.txt; \
		rc=$$?; cat $(PNR_DIR)/summary.txt; exit $$rc

# GATE-LEVEL CHECKS
# The routed netlist of the request ingress leaves reset in Icarus with every
# control output known (dv/gate/run_gate.sh). In make pnr-gate-top a routed
# unit (the ingress unless PNR_GL_UNIT and PNR_GL_RTL name another) stands in
# for its RTL in the top-level testbench under Verilator for the tests of
# dv/gate/top_tests.txt. The unit's own checkers look at its inner signals,
# so their binds are left out of that build.
PNR_GL_UNIT    ?= mhn_req_ingress
PNR_GL_RTL     ?= rtl/mhn_req_ingress.v rtl/mhn_req_decode.v rtl/mhn_req_credit.v
PNR_GL_MODULES  = $(basename $(notdir $(PNR_GL_RTL)))
PNR_GL_NETLIST  = $(PNR_DIR)/$(PNR_GL_UNIT)/results/asap7/$(PNR_GL_UNIT)/base/6_final.v
PNR_GATE_TOP    = $(PNR_DIR)/gate_top/$(PNR_GL_UNIT)
ASAP7_MODELS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr-gate-top

pnr-gate:
	dv/gate/run_gate.sh $(PNR_GL_NETLIST) $(PNR_DIR)/gate

pnr-gate-top:
	@test "$(SIM_COVERAGE)" = 0 || { echo "pnr-gate-top needs SIM_COVERAGE=0" >&2; exit 1; }
	@test -s $(PNR_GL_NETLIST) || { echo "no netlist $(PNR_GL_NETLIST)" >&2; exit 1; }
	mkdir -p $(PNR_GATE_TOP)/sva
	for file in $(SIM_SVA_SRCS); do \
		sed $(foreach module,$(PNR_GL_MODULES),-e '/^bind $(module) /d') $$file \
			> $(PNR_GATE_TOP)/sva/$$(basename $$file); \
	done
	grep -v -x -F $(addprefix -e ,$(PNR_GL_RTL)) $(SIM_RTL_F) > $(PNR_GATE_TOP)/rtl.f
	verilator $(SIM_VFLAGS) -Wno-SPECIFYIGN -j $(SIM_BUILD_JOBS) --top-module mhn_tb_top \
		-Mdir $(PNR_GATE_TOP)/obj -o mhn_tb_top -f $(PNR_GATE_TOP)/rtl.f -f $(SIM_RAM_F) \
		$(PNR_GL_NETLIST) $(ASAP7_MODELS) $(SIM_EXTRA) $(addprefix $(PNR_GATE_TOP)/sva/,$(notdir $(SIM_SVA_SRCS))) \
		dv/tb/mhn_tb_pkg.sv dv/tb/mhn_tb_top.sv > $(PNR_GATE_TOP)/build.log 2>&1 \
		|| { tail -40 $(PNR_GATE_TOP)/build.log; exit 1; }
	dv/tests/run_tests.sh $(PNR_GATE_TOP)/obj/mhn_tb_top dv/gate/top_tests.txt /dev/null \
		$(PNR_GATE_TOP)/logs 2

# make pnr-gate-slice tries to compile the whole slice's netlist from make
# synth in Icarus under a memory limit (PNR_SLICE_GB), and reports its time
# and peak memory. It fails when the netlist does not load.
PNR_SLICE_NETLIST ?= $(SPLIT_JOINED)
PNR_SLICE_GB      ?= 8
PNR_SLICE_DIR     := $(PNR_DIR)/gate_slice

.PHONY: pnr-gate-slice

pnr-gate-slice:
	@test -s $(PNR_SLICE_NETLIST) || { echo "no slice netlist $(PNR_SLICE_NETLIST)" >&2; exit 1; }
	mkdir -p $(PNR_SLICE_DIR)
	ulimit -v $$(( $(PNR_SLICE_GB) * 1024 * 1024 )); \
	/usr/bin/time -f 'wall %e s, peak %M KB, exit %x' -o $(PNR_SLICE_DIR)/time.txt \
		timeout 3600 iverilog -g2012 -o $(PNR_SLICE_DIR)/slice.vvp -s mhn_slice $(PNR_SLICE_NETLIST) \
		$(ASAP7_MODELS) $(shell cat $(SIM_RAM_F)) > $(PNR_SLICE_DIR)/build.log 2>&1; \
	rc=$$?; cat $(PNR_SLICE_DIR)/time.txt; grep -v 'sorry: ifnone\|Timing checks' $(PNR_SLICE_DIR)/build.log | tail -3; exit $$rc
