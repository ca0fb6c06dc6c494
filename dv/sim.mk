# TOP-LEVEL SIMULATION
# Included by the top Makefile. Every output goes under build/sim/.

SIM_DIR       := build/sim
SIM_RTL_F     ?= rtl/mhn_slice.f
SIM_RAM_F     ?= dv/ram/ram_models.f
SIM_JOBS      ?= $(shell nproc)
SIM_BUILD_JOBS ?= 0
SIM_REF       ?= 1
SIM_REF_SRCS  ?= dv/model/mhn_ref_pkg.sv dv/model/mhn_ref_checker.sv
SIM_SVA_SRCS  := $(wildcard dv/sva/*.sv)
SIM_TB_SRCS   := $(SIM_SVA_SRCS) dv/tb/mhn_tb_pkg.sv dv/tb/mhn_tb_top.sv
SIM_TB_DEPS   := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh dv/sva/*.sv)
SIM_BIN       := $(SIM_DIR)/obj/mhn_tb_top
SIM_COVERAGE  ?= 1
SIM_COV_DIR   := $(SIM_DIR)/coverage
SELF_BIN      := $(SIM_DIR)/self/mhn_tb_selftest

# Testbench warnings do not stop the build; the lint target covers the RTL.
SIM_VFLAGS := --binary --timing --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-WIDTH -Wno-UNUSED -Wno-TIMESCALEMOD \
	-Irtl -Idv/tb -Idv/tests

# One build serves the tests and the coverage report. The tests run on the
# line, branch and cover-point counters unless SIM_COVERAGE=0.
ifeq ($(SIM_COVERAGE),1)
SIM_VFLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
SIM_TB_DEPS += dv/coverage/coverage.vlt
SIM_RUNNER := dv/coverage/run_sim.sh
else
SIM_RUNNER := $(SIM_BIN)
endif

# A trace build (SIM_TRACE=1, best in its own SIM_DIR) takes +VCD=file
SIM_TRACE ?= 0
ifeq ($(SIM_TRACE),1)
SIM_VFLAGS += --trace +define+MHN_TRACE
endif

ifeq ($(SIM_REF),1)
SIM_VFLAGS += +define+MHN_REF_CHECKER -Idv/model
SIM_EXTRA  := $(SIM_REF_SRCS)
SIM_TB_DEPS += $(wildcard dv/model/*.sv dv/model/*.svh)
endif

.PHONY: sim-build test-top sim-selftest test-tb FORCE

sim-build: $(SIM_BIN)

$(SIM_BIN): $(SIM_TB_DEPS) $(SIM_RTL_F) $(SIM_RAM_F) $(shell cat $(SIM_RTL_F) $(SIM_RAM_F) 2>/dev/null) \
		rtl/mhn_defs.vh $(SIM_DIR)/flags.txt
	mkdir -p $(SIM_DIR)/obj
	verilator $(SIM_VFLAGS) -j $(SIM_BUILD_JOBS) --top-module mhn_tb_top -Mdir $(SIM_DIR)/obj -o mhn_tb_top \
		-f $(SIM_RTL_F) -f $(SIM_RAM_F) $(SIM_EXTRA) $(SIM_TB_SRCS) > $(SIM_DIR)/build.log 2>&1 \
		|| { tail -40 $(SIM_DIR)/build.log; exit 1; }

# A change of flags (SIM_COVERAGE, SIM_REF) rebuilds the simulator
$(SIM_DIR)/flags.txt: FORCE
	@mkdir -p $(SIM_DIR)
	@echo '$(SIM_VFLAGS)' | cmp -s - $@ || echo '$(SIM_VFLAGS)' > $@

test-top: $(SIM_BIN)
	rm -rf $(SIM_COV_DIR)/top
	SIM_BIN=$(SIM_BIN) SIM_COV_OUT=$(SIM_COV_DIR)/top \
	dv/tests/run_tests.sh $(SIM_RUNNER) dv/tests/top_tests.txt dv/tests/known_fail.txt \
		$(SIM_DIR)/logs $(SIM_JOBS)

# Testbench self-tests: the models against small drivers, no RTL
sim-selftest: $(SELF_BIN)

$(SELF_BIN): $(SIM_TB_DEPS) dv/tb/mhn_tb_selftest.sv rtl/mhn_defs.vh
	mkdir -p $(SIM_DIR)/self
	verilator $(SIM_VFLAGS) -j $(SIM_BUILD_JOBS) --top-module mhn_tb_selftest -Mdir $(SIM_DIR)/self \
		-o mhn_tb_selftest dv/tb/mhn_tb_pkg.sv dv/tb/mhn_tb_selftest.sv \
		> $(SIM_DIR)/self_build.log 2>&1 || { tail -40 $(SIM_DIR)/self_build.log; exit 1; }

test-tb: $(SELF_BIN)
	dv/tests/run_tests.sh $(SELF_BIN) dv/tests/tb_tests.txt /dev/null $(SIM_DIR)/self_logs $(SIM_JOBS)
