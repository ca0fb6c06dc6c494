# UNIT TESTBENCHES
# Included by the top Makefile. Every output goes under build/unit/.

UNIT_DIR   := build/unit
UNIT_NAMES := tracker tracker_fault snoop_filter snoop_engine mem_if data_buffer err_regs
UNIT_BUILD_JOBS ?= 0
UNIT_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv
UNIT_SVA   := $(wildcard dv/sva/*.sv)
UNIT_COVERAGE ?= 1

ifeq ($(UNIT_COVERAGE),1)
UNIT_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
endif

unit_rtl_tracker      := $(wildcard rtl/mhn_tracker*.v) rtl/mhn_rr_arbiter.v rtl/mhn_proto_actions.v rtl/mhn_proto_engine.v \
	rtl/mhn_stash_unit.v
unit_rtl_tracker_fault := rtl/mhn_tracker_fault.v rtl/mhn_rr_arbiter.v
unit_rtl_snoop_filter := rtl/mhn_ram_256x256.v $(wildcard rtl/mhn_sf_*.v) rtl/mhn_snoop_filter.v \
	dv/ram/fakeram7_core.v dv/ram/fakeram7_256x256.v
unit_rtl_snoop_engine := $(wildcard rtl/mhn_se_*.v) rtl/mhn_fifo_control.v rtl/mhn_rr_arbiter.v \
	rtl/mhn_snoop_engine.v rtl/mhn_ram_128x64_1r1w.v dv/ram/fakeregfile_128x64.v
unit_rtl_mem_if       := $(wildcard rtl/mhn_mi_*.v) rtl/mhn_mem_if.v \
	rtl/mhn_data_buffer.v $(wildcard rtl/mhn_db_*.v) rtl/mhn_fifo_control.v rtl/mhn_rr_arbiter.v \
	rtl/mhn_ram_64x256.v rtl/mhn_ram_256x256.v rtl/mhn_ram_128x64.v rtl/mhn_ram_128x64_1r1w.v \
	dv/ram/fakeram7_core.v dv/ram/fakeram7_64x256.v dv/ram/fakeram7_256x256.v \
	dv/ram/fakeram7_128x64.v dv/ram/fakeregfile_128x64.v
unit_rtl_data_buffer  := rtl/mhn_data_buffer.v $(wildcard rtl/mhn_db_*.v) rtl/mhn_fifo_control.v \
	rtl/mhn_rr_arbiter.v rtl/mhn_ram_64x256.v rtl/mhn_ram_256x256.v rtl/mhn_ram_128x64.v \
	dv/ram/fakeram7_core.v dv/ram/fakeram7_64x256.v dv/ram/fakeram7_256x256.v dv/ram/fakeram7_128x64.v
unit_rtl_err_regs     := $(wildcard rtl/mhn_err_*.v)

.PHONY: test-unit FORCE
.PRECIOUS: $(UNIT_DIR)/%/tb

.SECONDEXPANSION:
$(UNIT_DIR)/%/tb: dv/unit/%/tb_$$*.sv $(UNIT_SVA) rtl/mhn_defs.vh $(wildcard rtl/*.v dv/ram/*.v) \
		$(UNIT_DIR)/flags.txt dv/coverage/coverage.vlt
	mkdir -p $(UNIT_DIR)/$*
	verilator $(UNIT_FLAGS) -j $(UNIT_BUILD_JOBS) --top-module tb_$* -Mdir $(UNIT_DIR)/$*/obj -o ../tb \
		$(unit_rtl_$*) $(UNIT_SVA) $< > $(UNIT_DIR)/$*/build.log 2>&1 \
		|| { tail -30 $(UNIT_DIR)/$*/build.log; exit 1; }

$(UNIT_DIR)/flags.txt: FORCE
	@mkdir -p $(UNIT_DIR)
	@echo '$(UNIT_FLAGS)' | cmp -s - $@ || echo '$(UNIT_FLAGS)' > $@

unit-%: $(UNIT_DIR)/%/tb
	rm -f $(UNIT_DIR)/$*/coverage.dat
	cd $(UNIT_DIR)/$* && ./tb +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
		+verilator+coverage+file+coverage.dat > run.log 2>&1; \
		rc=$$?; tail -3 run.log; \
		if [ $$rc -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' run.log && ! grep -q '%Error' run.log; then \
			echo "unit $*: PASS"; else echo "unit $*: FAIL (rc $$rc)"; exit 1; fi

test-unit:
	@pass=0; fail=0; \
	for u in $(UNIT_NAMES); do \
		if $(MAKE) --no-print-directory unit-$$u; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "unit testbenches: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
