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

.PHONY: all lint test elab synth pnr coverage formal mutants model falsealarm clean help
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# Run every registered test and compare with the known-issues list
test:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	@for t in $(TESTS); do $(MAKE) --no-print-directory test-$$t || true; done
	@python3 scripts/check_results.py $(RESULTS) README.md $(TESTS)

clean:
	rm -rf $(BUILD)

help:
	@echo "targets: lint test elab synth pnr coverage formal mutants model falsealarm"
	@echo "tests:   $(TESTS)"
