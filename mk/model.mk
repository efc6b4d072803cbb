# Reference model

MODEL_DIR    := $(BUILD)/model
MODEL_SRCS   := dv/model/mld_model.c dv/model/mld_model_job.c
MODEL_CFLAGS := -std=gnu99 -O2 -ffp-contract=off -fno-fast-math -Wall -Wextra

$(MODEL_DIR)/libmld_model.so: $(MODEL_SRCS) dv/model/mld_model.h
	@mkdir -p $(MODEL_DIR)
	$(CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_SRCS) -lm

$(MODEL_DIR)/mld_falsealarm: dv/model/mld_falsealarm.c $(MODEL_SRCS) dv/model/mld_model.h
	@mkdir -p $(MODEL_DIR)
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/mld_falsealarm.c $(MODEL_SRCS) -lm

TESTS += model_py
.PHONY: test-model_py
test-model_py:
	@scripts/run_test.sh model_py bash -c "$(MAKE) --no-print-directory $(MODEL_DIR)/libmld_model.so && \
	  cd dv/model && python3 test_model.py ../../$(MODEL_DIR)/libmld_model.so"

TESTS += model_dpi
.PHONY: test-model_dpi
test-model_dpi:
	@scripts/run_test.sh model_dpi bash -c "rm -rf $(MODEL_DIR)/dpi && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(MODEL_DIR)/dpi --top-module mld_model_dpi_tb \
	  -CFLAGS '-O2 -ffp-contract=off' -LDFLAGS -lm \
	  dv/model/mld_model_pkg.sv dv/model/mld_model_dpi_tb.sv \
	  $(abspath $(MODEL_SRCS)) $(abspath dv/model/mld_model_dpi.c) && \
	  $(MODEL_DIR)/dpi/Vmld_model_dpi_tb +verilator+rand+reset+2 +verilator+seed+7"

# 100,000 fault-free FP tiles, outside CI
falsealarm: $(MODEL_DIR)/mld_falsealarm
	$(MODEL_DIR)/mld_falsealarm 100000
