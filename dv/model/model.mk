# REFERENCE MODEL SELF-TEST
# Included by the top Makefile. Every output goes under build/model/.

MODEL_DIR  := build/model
MODEL_SRCS := dv/model/mhn_ref_pkg.sv dv/model/mhn_ref_checker.sv dv/model/mhn_ref_selftest_if.sv \
	dv/model/mhn_ref_checker_selftest.sv
MODEL_DEPS := $(wildcard dv/model/*.sv dv/model/*.svh) rtl/mhn_defs.vh
MODEL_BIN  := $(MODEL_DIR)/obj/mhn_ref_checker_selftest

.PHONY: model-selftest

$(MODEL_BIN): $(MODEL_DEPS)
	mkdir -p $(MODEL_DIR)/obj
	verilator --binary --timing -j 0 -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/model \
		--top-module mhn_ref_checker_selftest -Mdir $(MODEL_DIR)/obj -o mhn_ref_checker_selftest \
		$(MODEL_SRCS) > $(MODEL_DIR)/build.log 2>&1 || { tail -40 $(MODEL_DIR)/build.log; exit 1; }

# The self-test drives illegal sequences on purpose, so the checker's
# errors are expected; the verdict is the last line of the log.
model-selftest: $(MODEL_BIN)
	$(MODEL_BIN) +verilator+error+limit+1000000 > $(MODEL_DIR)/selftest.log 2>&1 && \
		grep -q '^selftest: PASSED' $(MODEL_DIR)/selftest.log || \
		{ grep -E '^selftest: (FAIL|[0-9])' $(MODEL_DIR)/selftest.log; exit 1; }
	@grep -E '^selftest: [0-9]+ cases' $(MODEL_DIR)/selftest.log
