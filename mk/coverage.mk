# Line, branch and functional coverage

COV_DIR      := $(BUILD)/cov
COV_TESTS    ?= $(TESTS)
COV_VTBFLAGS := $(VTBFLAGS) --coverage-line --coverage-user +define+MLD_COVER

# Build every testbench again with coverage into its own tree, run each test and keep its data files.
# The binaries write coverage.dat and the random class writes cover_<test>.txt into the working
# directory, so the tests run one at a time.
.PHONY: coverage coverage-report
coverage:
	@rm -rf $(COV_DIR)/dat; mkdir -p $(COV_DIR)/dat
	@for test in $(COV_TESTS); do \
	  rm -f coverage.dat cover_*.txt; \
	  $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build VTBFLAGS="$(COV_VTBFLAGS)" test-$$test; \
	  if [ -f coverage.dat ]; then mv coverage.dat $(COV_DIR)/dat/$$test.dat; \
	  else echo "[cov] $$test wrote no coverage data"; echo $$test >> $(COV_DIR)/dat/missing.txt; fi; \
	  for file in cover_*.txt; do \
	    if [ -f $$file ]; then mv $$file $(COV_DIR)/dat/$$test.cover; echo "[cov] $$test: functional coverage kept"; fi; \
	  done; \
	done
	@$(MAKE) --no-print-directory coverage-report

# Merge what the last run left and report it
coverage-report:
	@ls $(COV_DIR)/dat/*.dat > /dev/null 2>&1 || { echo "[cov] no coverage data in $(COV_DIR)/dat"; exit 1; }
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	@python3 scripts/coverage_report.py $(COV_DIR)/merged.dat $(COV_DIR)/dat | tee $(COV_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}
