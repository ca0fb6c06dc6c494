# Manresa-HN build and check targets.

TOP      := mhn_slice
RTL_F    := rtl/mhn_slice.f
RAM_F    := dv/ram/ram_models.f
BUILD    := build
export TMPDIR ?= /tmp

.PHONY: ci lint lint-verilator lint-slang elab test test-unit model mutants clean

ci: lint elab test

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

clean:
	rm -rf $(BUILD)

# MUTANTS (deliberate test bugs on copies under build/mutants)
mutants:
	dv/mutants/run.sh
