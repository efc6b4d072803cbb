# False-alarm run through the reduced design, outside make test

FA_TILES   ?= 100000
FA_CHUNKS  ?= 16
FA_SEED    ?= 1
FA_TIMEOUT ?= 3600
FA_DIR     := $(BUILD)/falsealarm_rtl

# Run the chunks in parallel, then add up their totals and fail on any retry, transient or repair
.PHONY: falsealarm-rtl
falsealarm-rtl:
	@$(MAKE) --no-print-directory $(TOP_SMALL)
	@rm -rf $(FA_DIR)
	@start=$$(date +%s); \
	python3 scripts/random_sweep.py $(TOP_SMALL) $(FA_SEED) $$(( $(FA_SEED) + $(FA_CHUNKS) - 1 )) \
	  --test falsealarm --plusarg +tiles=$$(( ($(FA_TILES) + $(FA_CHUNKS) - 1) / $(FA_CHUNKS) )) \
	  --par $(PAR) --timeout $(FA_TIMEOUT) --out $(FA_DIR); \
	rc=$$?; \
	cat $(FA_DIR)/falsealarm_*.log | awk -v rc=$$rc -v target=$(FA_TILES) -v seconds=$$(( $$(date +%s) - start )) ' \
	  /^\[fa\] total:/ { tiles += $$3; jobs += $$5; retries += $$7; transients += $$9; repairs += $$11; exc += $$13 } \
	  END { \
	    printf "[fa] %d tiles in %d jobs through the design in %d s\n", tiles, jobs, seconds; \
	    printf "[fa] false alarms: %d (%d retries, %d transients, %d repairs), %d data exceptions\n", \
	      retries, retries, transients, repairs, exc; \
	    if (rc != 0) print "[fa] a chunk failed, see above"; \
	    if (tiles < target) printf "[fa] only %d of %d tiles counted\n", tiles, target; \
	    if (rc != 0 || tiles < target || retries + transients + repairs > 0) { print "TEST FAILED"; exit 1 } \
	    print "TEST PASSED" }'
