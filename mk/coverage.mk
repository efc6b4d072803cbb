# Line, branch and functional coverage

COV_DIR      := $(BUILD)/cov
COV_TESTS    ?= $(TESTS)
COV_JOBS     ?= 2
COV_TIMEOUT  ?= 3600
COV_FLAGS    := --coverage-line --coverage-user +define+MLD_COVER
COV_VTBFLAGS := $(VTBFLAGS) $(COV_FLAGS)

COV_COMMIT   ?= $(shell git rev-parse --short HEAD 2>/dev/null || echo unknown)

# The unit scripts that build their own testbench read MLD_BUILD and MLD_COVER_FLAGS
COV_ENV       = MLD_BUILD=$(COV_DIR)/build MLD_COVER_FLAGS="$(COV_FLAGS)"
COV_SUBMAKE   = $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build VTBFLAGS="$(COV_VTBFLAGS)"
COV_MAKE      = $(COV_ENV) $(COV_SUBMAKE)

# Entries of the tree that a test may read, linked into each test's own run folder
COV_LINKS    := Makefile README.md mk rtl dv scripts sw doc formal syn

# Every test runs in its own folder under $(COV_DIR)/run, because the binaries write coverage.dat
# and the random class writes cover_<test>.txt into the working directory. The folder links to the
# tree and holds its own build folder, whose results, logs and cov entries lead to $(COV_DIR), so
# results stay apart from those of make test and a test's other build files go with its folder.
.PHONY: coverage coverage-build coverage-run coverage-report
coverage:
	@echo "[cov] start $$(date -u '+%F %T') UTC on commit $(COV_COMMIT), $(COV_JOBS) tests at a time"
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/run $(COV_DIR)/results $(COV_DIR)/logs; mkdir -p $(COV_DIR)/dat
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory coverage-build; \
	  $(MAKE) --no-print-directory coverage-run; run_status=$$?; \
	  $(MAKE) --no-print-directory coverage-report; report_status=$$?; \
	  echo "[cov] end $$(date -u '+%F %T') UTC, $$(( ($$(date +%s) - start) / 60 )) minutes"; \
	  if [ $$run_status -ne 0 ]; then echo "[cov] test results not as expected"; fi; \
	  if [ $$report_status -ne 0 ]; then echo "[cov] coverage target missed"; fi; \
	  [ $$run_status -eq 0 ] && [ $$report_status -eq 0 ]

# Build the reduced testbench and the model first, as two tests must never build them at once.
# Its run-once code (the Slow files) compiles without optimization to shorten the build.
COV_COPT      ?= -O1
COV_SLOW_COPT ?= -O0
coverage-build:
	@echo "[cov] building the reduced top-level testbench and the model with coverage"
	@start=$$(date +%s); \
	  $(COV_MAKE) $(COV_DIR)/build/top/small/Vmld_top_tb JOBS=$(TOP_JOBS) TOP_COPT=$(COV_COPT) TOP_SLOW_COPT=$(COV_SLOW_COPT) \
	  && echo "[cov] small testbench built with $(COV_COPT) ($(COV_SLOW_COPT) for run-once code) in $$(( $$(date +%s) - start )) s" \
	  || echo "[cov] small testbench build failed"
	@$(COV_MAKE) $(COV_DIR)/build/model/libmld_model.so || echo "[cov] model build failed"

# Tests on the window force build and the full-size build, which run after the others
COV_LATE       = $(addprefix top_,$(TOP_WIN_FORCE)) top_perf_256

# Only the late tests use these builds, so they compile on one core while the other tests run.
# Both skip C++ optimization to save build time. The full size takes no line coverage, because
# with it the model holds about 300 MB of C++ that does not compile in the time of a run, so
# top_perf_256 gives functional data only. COV_FULL_FLAGS="$(COV_FLAGS)" restores it.
COV_LATE_COPT  ?= -O0
COV_FULL_FLAGS ?= --coverage-user +define+MLD_COVER
coverage-build-late:
	@for size in small_win full; do \
	  flags="$(COV_FLAGS)"; if [ $$size = full ]; then flags="$(COV_FULL_FLAGS)"; fi; \
	  start=$$(date +%s); echo "[cov] building the $$size testbench with $(COV_LATE_COPT) $$flags"; \
	  $(COV_ENV) $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build VTBFLAGS="$(VTBFLAGS) -j 1 --build-jobs 1 $$flags" \
	    $(COV_DIR)/build/top/$$size/Vmld_top_tb JOBS=1 TOP_COPT=$(COV_LATE_COPT) \
	    && echo "[cov] $$size testbench built in $$(( $$(date +%s) - start )) s" \
	    || echo "[cov] $$size testbench build failed"; \
	done

# Run COV_TESTS, COV_JOBS at a time, adding their data to what is there, and check the results.
# The late builds go in the background while the other tests run, and their tests wait for them.
# The recovery, safety and directed coverage tests start first, so that a run cut short still
# holds the data of the units and bins that only they reach
COV_FIRST      ?= rcv_unit saf_unit top_saf_force top_saf_drain top_saf_bus top_saf_fields top_saf_scrub \
                  top_saf_drain_busy top_cov_formats top_cov_verdicts top_cov_alarms top_desc_errors \
                  top_desc_window top_rand_column_paths top_rand_lane_twice top_rand_large_sizes \
                  top_repair_columns top_repair top_rcv_paths top_rcv_spare_bit5 top_two_columns \
                  top_reset_recover top_watchdog top_wr_decerr top_stcount top_poison top_bus_errors
COV_EARLY_TESTS = $(foreach test,$(COV_FIRST),$(filter $(test),$(COV_TESTS))) \
                  $(filter-out $(COV_FIRST) $(COV_LATE),$(COV_TESTS))
COV_LATE_TESTS  = $(filter $(COV_LATE),$(COV_TESTS))
coverage-run:
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/results $(COV_DIR)/logs
	@builder=; if [ -n "$(COV_LATE_TESTS)" ]; then \
	    echo "[cov] late builds in the background, log in $(COV_DIR)/late-build.log"; \
	    $(MAKE) --no-print-directory coverage-build-late > $(COV_DIR)/late-build.log 2>&1 & builder=$$!; \
	  fi; \
	  $(MAKE) --no-print-directory -k -j $(COV_JOBS) $(addprefix cov-,$(COV_EARLY_TESTS)) || true; \
	  if [ -n "$$builder" ]; then \
	    echo "[cov] waiting for the late builds"; wait $$builder; cat $(COV_DIR)/late-build.log; \
	    $(MAKE) --no-print-directory -k -j $(COV_JOBS) $(addprefix cov-,$(COV_LATE_TESTS)) || true; \
	  fi
	@status=0; python3 scripts/check_results.py $(COV_DIR)/results README.md $(COV_TESTS) || status=1; \
	  late=$$(cd $(COV_DIR)/results && grep -l '^timeout' $(COV_TESTS) 2>/dev/null | tr '\n' ' '); \
	  if [ -n "$$late" ]; then echo "[cov] timed out after $(COV_TIMEOUT) s: $$late"; status=1; fi; \
	  exit $$status

cov-%:
	@run=$(COV_DIR)/run/$*; rm -rf $$run; mkdir -p $$run/build $$(dirname $$run/$(COV_DIR)); \
	  for entry in $(COV_LINKS); do if [ -e $$entry ]; then ln -s $(CURDIR)/$$entry $$run/$$entry; fi; done; \
	  ln -s $(CURDIR)/$(COV_DIR) $$run/$(COV_DIR); \
	  ln -s $(CURDIR)/$(COV_DIR)/results $$run/build/results; ln -s $(CURDIR)/$(COV_DIR)/logs $$run/build/logs; \
	  rm -f $(COV_DIR)/results/$* $(COV_DIR)/dat/$*.dat $(COV_DIR)/dat/$*.cover $(COV_DIR)/dat/$*.none; \
	  (cd $$run && $(COV_ENV) exec timeout -k 60 $(COV_TIMEOUT) $(COV_SUBMAKE) test-$*); status=$$?; \
	  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	    echo timeout > $(COV_DIR)/results/$*; echo "[cov] $*: TIMEOUT after $(COV_TIMEOUT) s"; \
	  elif [ ! -f $(COV_DIR)/results/$* ]; then \
	    echo missing > $(COV_DIR)/results/$*; echo "[cov] $*: no result"; \
	  fi; \
	  set -- $$run/coverage*.dat; \
	  if [ ! -f $$1 ]; then echo "[cov] $*: no coverage data"; touch $(COV_DIR)/dat/$*.none; \
	  elif [ $$# -eq 1 ]; then mv $$1 $(COV_DIR)/dat/$*.dat; \
	  else verilator_coverage --write $(COV_DIR)/dat/$*.dat "$$@" > /dev/null \
	    && echo "[cov] $*: coverage data of $$# runs merged"; fi; \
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
