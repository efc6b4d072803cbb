# Non-finite values that the checker must release as data exceptions

# Overflowing magnitudes and an infinite weight with no fault
$(eval $(call top_test,nonfinite_data,SMALL,nonfinite_data,1761))

# Bit 30 stuck at 1 turns one result into infinity beside each magnitude of the rule, then beside small ones
$(eval $(call top_test,nonfinite_fault,SMALL,nonfinite_fault,1762))

# The tiles of both tests on the model alone, with the conditions that hold each infinity back
TESTS += top_nonfinite_tile
.PHONY: test-top_nonfinite_tile
test-top_nonfinite_tile:
	@scripts/run_test.sh top_nonfinite_tile bash -c '$(MAKE) --no-print-directory $(MODEL_DIR)/libmld_model.so && \
	  python3 dv/top/mld_top_nonfinite.py $(MODEL_DIR)/libmld_model.so'
