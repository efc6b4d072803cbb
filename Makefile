# Malindang-NPU build and test

SHELL      := /bin/bash
BUILD      := build
RESULTS    := $(BUILD)/results
export TMPDIR ?= /tmp

VERILATOR  ?= verilator
VFLAGS     := -Wall --assert -Irtl/include
JOBS       ?= 2
VTBFLAGS   := --binary --timing --assert -Wno-fatal -Irtl/include -Idv/common \
              --x-assign unique --x-initial unique -j $(JOBS) --build-jobs $(JOBS) \
              --output-split 20000 --output-split-cfuncs 2000

TESTS      :=
LINT_TOPS  :=

.PHONY: all lint test test-full elab synth pnr coverage formal mutants model falsealarm clean help
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# Build the shared top-level testbenches first, then run every registered test
# TEST_JOBS at a time, and compare the results with the known-issues list
TEST_JOBS  ?= 1
TOP_JOBS   ?= $(JOBS)

# Start the tests of a minute or more first, so that none of them is left running alone at the end
TESTS_LONG := top_saf_drain top_pool top_dw top_conv_small top_dw_cost feed_win top_saf_drain_busy \
              feed_full top_perf_256 top_random_conv_pad top_random_304 top_fmap_n256 top_random_306 \
              top_random_101 gls_common_fifo top_tight_windows
TESTS_ORDER = $(filter $(TESTS_LONG),$(TESTS)) $(filter-out $(TESTS_LONG),$(TESTS))

test:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -j 2 top-build JOBS=$(TOP_JOBS) || echo "[test] top-level testbench build failed"
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix test-,$(TESTS_ORDER)) || true
	@python3 scripts/check_results.py $(RESULTS) README.md $(TESTS)

# Run the full-size top-level tests, which take too long for the regression
test-full:
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory top-build-full JOBS=$(TOP_JOBS) || echo "[test] full-size testbench build failed"
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix test-,$(TESTS_FULL)) || true
	@python3 scripts/check_results.py $(RESULTS) README.md $(TESTS_FULL)

clean:
	rm -rf $(BUILD)

help:
	@echo "targets: lint test elab synth pnr coverage formal mutants model falsealarm"
	@echo "tests:   $(TESTS)"
	@echo "full:    $(TESTS_FULL)"
