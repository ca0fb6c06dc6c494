# Manresa-HN build and check targets.

TOP      := mhn_slice
RTL_F    := rtl/mhn_slice.f
RAM_F    := dv/ram/ram_models.f
BUILD    := build
export TMPDIR ?= /tmp

.PHONY: ci lint lint-verilator lint-slang elab test test-unit model mutants mutant-proofs synth synth-unit clean

ci: lint elab test mutants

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

test: test-unit test-top

# MODEL CHECKING (outside CI)
model:
	$(MAKE) -C dv/murphi

# SYNTHESIS AND TIMING (outside CI)
SYN_DIR  := $(BUILD)/syn
SYN_FLOW  = $(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_DIR)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(SYN_DIR)/sta
	$(SYN_FLOW) synth
	SYN_LIBS="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	SYN_NETLIST=$(CURDIR)/$(SYN_DIR)/results/asap7/mhn_slice/base/1_2_yosys.v \
	SYN_SDC=$(CURDIR)/syn/constraints.sdc SYN_REPORT_DIR=$(CURDIR)/$(SYN_DIR)/sta \
		sta -no_init -exit syn/sta.tcl > $(SYN_DIR)/sta/sta.log 2>&1 \
		|| { tail -20 $(SYN_DIR)/sta/sta.log; exit 1; }
	syn/report.sh $(SYN_DIR) > $(SYN_DIR)/summary.txt; \
		rc=$$?; cat $(SYN_DIR)/summary.txt; exit $$rc

clean:
	rm -rf $(BUILD)

# MUTANTS (deliberate test bugs on copies under build/mutants)
# In ci the mutants wait for the other checks, because a kill means nothing
# until the unmutated design passes the same tests.
ifneq ($(filter ci,$(MAKECMDGOALS)),)
mutants: lint elab test
endif

mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

# MUTANT PROOFS (alone; make mutants runs each as the last group of its row)
MUTANT_PROOFS ?= M05 M17

mutant-proofs:
	dv/formal/mutant_proof.py $(MUTANT_PROOFS)

# UNIT TIMING (outside CI)
# make synth-unit UNIT=mhn_err_merge times one unit with its submodules.
# UNIT_ABC=quick maps with two abc rounds instead of the flow's five, for
# units whose mapping would take too long.
SYN_UNIT_DIR := $(BUILD)/syn_unit
UNIT_FLOW  = $(MAKE) -s -C $(SYN_UNIT_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_HOME=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_UNIT_DIR)
UNIT_PRINT = $(UNIT_FLOW) print-$(1) | sed 's/^$(1): //'
UNIT_OUT_DIR = $(SYN_UNIT_DIR)/$(UNIT)$(if $(filter quick,$(UNIT_ABC)),-quick)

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
	UNIT_PERIOD=2500 \
		sh -c 'yosys -q -l $$UNIT_OUT/yosys.log -c syn/unit/synth.tcl > /dev/null && \
		sta -no_init -exit syn/unit/sta.tcl > $$UNIT_OUT/sta.log 2>&1' \
		|| { tail -20 $(UNIT_OUT_DIR)/yosys.log $(UNIT_OUT_DIR)/sta.log; exit 1; }
	syn/unit/report.sh $(UNIT_OUT_DIR) > $(UNIT_OUT_DIR)/summary.txt; \
		rc=$$?; cat $(UNIT_OUT_DIR)/summary.txt; exit $$rc
