# Results driven to infinity, by an overflow or by a stuck bit

# Accumulator overflow in a BF16 GEMM after a committed column
$(eval $(call top_test,rand_overflow_committed_column,SMALL,rand_overflow_committed_column,1729))
$(eval $(call top_test,rand_overflow_committed_column_full,FULL,rand_overflow_committed_column,1729))
$(eval $(call top_test,rand_overflow_committed_replay_full,FULL,rand_overflow_committed_replay,1729))
$(eval $(call top_test,rand_overflow_replay_full,FULL,rand_overflow_replay,1729))

# Stuck bit 30 that turns one result of 1.0 into infinity in a fault-free BF16 GEMM. The model prints the
# verdict of every run, and the tile check confirms on the model alone that the infinity is the only change.
TESTS += top_rand_stuck_infinity
.PHONY: test-top_rand_stuck_infinity
test-top_rand_stuck_infinity:
	@scripts/run_test.sh top_rand_stuck_infinity env MLD_MODEL_TRACE=1 $(call top_run,SMALL,rand_stuck_infinity,1730)

TESTS_FULL += top_rand_stuck_infinity_full
.PHONY: test-top_rand_stuck_infinity_full
test-top_rand_stuck_infinity_full:
	@scripts/run_test.sh top_rand_stuck_infinity_full env MLD_MODEL_TRACE=1 $(call top_run,FULL,rand_stuck_infinity,1730)

TESTS += top_rand_stuck_infinity_tile
.PHONY: test-top_rand_stuck_infinity_tile
test-top_rand_stuck_infinity_tile:
	@scripts/run_test.sh top_rand_stuck_infinity_tile bash -c '$(MAKE) --no-print-directory $(MODEL_DIR)/libmld_model.so && \
	  python3 dv/top/mld_top_stuck_infinity.py $(MODEL_DIR)/libmld_model.so'
