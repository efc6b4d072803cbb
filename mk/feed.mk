# Operand feed and checksum encoder

FEED_BUILD := $(BUILD)/feed

TESTS += feed_unit
.PHONY: test-feed_unit
test-feed_unit:
	@scripts/run_test.sh feed_unit python3 dv/feed/run_feed.py 1

TESTS += feed_full
.PHONY: test-feed_full
test-feed_full:
	@scripts/run_test.sh feed_full python3 dv/feed/run_feed.py 1 full

TESTS += feed_fadd
.PHONY: test-feed_fadd
test-feed_fadd:
	@scripts/run_test.sh feed_fadd bash -c "rm -rf $(FEED_BUILD)/fadd && mkdir -p $(FEED_BUILD)/fadd && \
	  python3 dv/feed/gen_fadd.py $(FEED_BUILD)/fadd/vectors.txt 20000 5 && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(FEED_BUILD)/fadd --top-module mld_cse_fadd_tb \
	  rtl/cse/mld_cse_fadd.v dv/feed/mld_cse_fadd_tb.sv && \
	  $(FEED_BUILD)/fadd/Vmld_cse_fadd_tb +vectors=$(FEED_BUILD)/fadd/vectors.txt +verilator+rand+reset+2 +verilator+seed+5"

LINT_TOPS += mld_feed mld_cse
