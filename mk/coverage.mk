# Line, branch and functional coverage

COV_DIR      := $(BUILD)/cov
COV_TESTS    ?= $(TESTS)
COV_JOBS     ?= $(TEST_JOBS)
COV_VTBFLAGS := $(VTBFLAGS) --coverage-line --coverage-user +define+MLD_COVER
COV_MAKE      = $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build VTBFLAGS="$(COV_VTBFLAGS)"

# Entries of the tree that a test may read, linked into each test's own run folder
COV_LINKS    := Makefile README.md mk rtl dv scripts sw doc formal syn build

# Build the shared top-level testbenches with coverage first, run COV_JOBS tests at a time and report.
# The binaries write coverage.dat and the random class writes cover_<test>.txt into the working
# directory, so every test runs in its own folder under $(COV_DIR)/run, which links to the tree
# and its build folder, so relative paths lead to the same files.
.PHONY: coverage coverage-build coverage-run coverage-report
coverage:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/run; mkdir -p $(COV_DIR)/dat
	@$(MAKE) --no-print-directory coverage-build
	@$(MAKE) --no-print-directory coverage-run
	@$(MAKE) --no-print-directory coverage-report

coverage-build:
	@echo "[cov] building the top-level testbenches with coverage"
	@$(COV_MAKE) -j 2 top-build JOBS=$(TOP_JOBS) || echo "[cov] top-level testbench build failed"

# Run COV_TESTS and add their data to what is there, for example after a new test
coverage-run:
	@mkdir -p $(COV_DIR)/dat
	@$(MAKE) --no-print-directory -k -j $(COV_JOBS) $(addprefix cov-,$(COV_TESTS)) || true

cov-%:
	@run=$(COV_DIR)/run/$*; rm -rf $$run; mkdir -p $$run; \
	  for entry in $(COV_LINKS); do if [ -e $$entry ]; then ln -s $(CURDIR)/$$entry $$run/$$entry; fi; done; \
	  rm -f $(COV_DIR)/dat/$*.dat $(COV_DIR)/dat/$*.cover $(COV_DIR)/dat/$*.none; \
	  (cd $$run && $(COV_MAKE) test-$*) || true; \
	  if [ -f $$run/coverage.dat ]; then mv $$run/coverage.dat $(COV_DIR)/dat/$*.dat; \
	  else echo "[cov] $*: no coverage data"; touch $(COV_DIR)/dat/$*.none; fi; \
	  for file in $$run/cover_*.txt; do \
	    if [ -f $$file ]; then mv $$file $(COV_DIR)/dat/$*.cover; echo "[cov] $*: functional coverage kept"; fi; \
	  done; \
	  rm -rf $$run

# Merge what the runs left and report it
coverage-report:
	@ls $(COV_DIR)/dat/*.dat > /dev/null 2>&1 || { echo "[cov] no coverage data in $(COV_DIR)/dat"; exit 1; }
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	@python3 scripts/coverage_report.py $(COV_DIR)/merged.dat $(COV_DIR)/dat | tee $(COV_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}
