# Top-level testbench and tests

TOP_TB_F    ?= rtl/mld_top.f
TOP_BINDS_F := dv/top/mld_top_binds.f
TOP_BINDS   := $(shell grep -v '^ *//' $(TOP_BINDS_F))
TOP_TB_SV   := dv/common/mld_tb_pkg.sv dv/common/mld_axil_if.sv dv/common/mld_axi_mem.sv \
               dv/top/mld_top_if.sv dv/top/mld_top_tb_pkg.sv dv/top/mld_top_tb.sv
TOP_TB_C    := dv/common/mld_tb_mem.c dv/common/mld_tb_sb.c dv/common/mld_tb_gen.c \
               $(filter-out %_dpi.c,$(wildcard dv/model/mld_model*.c))
TOP_TB_DEPS := $(TOP_TB_SV) $(TOP_TB_C) $(wildcard dv/top/*.svh dv/model/*.h) \
               $(wildcard $(TOP_TB_F) rtl/*/*.v rtl/include/*.vh) $(TOP_BINDS_F) $(TOP_BINDS)
TOP_DIR     ?= $(BUILD)/top
TOP_SMALL   := $(TOP_DIR)/small/Vmld_top_tb
TOP_FULL    := $(TOP_DIR)/full/Vmld_top_tb
TOP_COPT    ?= -O1
TOP_SLOW_COPT ?= $(TOP_COPT)

# Build one binary per array size, with every bound checker
define top_build
	@test -f $(TOP_TB_F) || { echo "[top] missing $(TOP_TB_F)"; exit 1; }
	@echo "[top] building $(1)"
	@$(VERILATOR) $(VTBFLAGS) -Idv/top -f $(TOP_TB_F) -f $(TOP_BINDS_F) $(TOP_TB_SV) $(TOP_TB_C) \
	  --top-module mld_top_tb --timescale 1ps/1ps $(2) -CFLAGS "-I$(CURDIR)/dv/model" \
	  -MAKEFLAGS "OPT_FAST=$(TOP_COPT) OPT_GLOBAL=$(TOP_COPT) OPT_SLOW=$(TOP_SLOW_COPT)" \
	  -Mdir $(TOP_DIR)/$(1) -o Vmld_top_tb > $(TOP_DIR)/$(1).log 2>&1 \
	  || { tail -n 40 $(TOP_DIR)/$(1).log; exit 1; }
endef

$(TOP_SMALL): $(TOP_TB_DEPS)
	@mkdir -p $(TOP_DIR)
	$(call top_build,small,-GROWS=8 -GDCOLS=8 -GSPM_KIB=64 -GAW=40)

$(TOP_FULL): $(TOP_TB_DEPS)
	@mkdir -p $(TOP_DIR)
	$(call top_build,full,-GROWS=32 -GDCOLS=32 -GSPM_KIB=512 -GAW=40)

.PHONY: top-build
top-build: $(TOP_SMALL) $(TOP_FULL)

TOP_MEM_TB  := $(BUILD)/top/mem/Vmld_axi_mem_tb

$(TOP_MEM_TB): dv/common/mld_tb_pkg.sv dv/common/mld_axi_mem.sv dv/common/mld_axi_mem_tb.sv dv/common/mld_tb_mem.c
	@mkdir -p $(BUILD)/top
	@echo "[top] building the memory model self-test"
	@$(VERILATOR) $(VTBFLAGS) dv/common/mld_tb_pkg.sv dv/common/mld_axi_mem.sv \
	  dv/common/mld_axi_mem_tb.sv dv/common/mld_tb_mem.c --top-module mld_axi_mem_tb \
	  --timescale 1ps/1ps -Mdir $(BUILD)/top/mem -o Vmld_axi_mem_tb > $(BUILD)/top/mem.log 2>&1 \
	  || { tail -n 40 $(BUILD)/top/mem.log; exit 1; }

TESTS += top_axi_mem
.PHONY: test-top_axi_mem
test-top_axi_mem:
	@scripts/run_test.sh top_axi_mem bash -c '$(MAKE) --no-print-directory $(TOP_MEM_TB) && \
	  $(TOP_MEM_TB) +verilator+rand+reset+2 +verilator+seed+10'

# Build if needed, then run one test on a fixed seed
top_run = bash -c '$(MAKE) --no-print-directory $(TOP_$(1)) && \
  $(TOP_$(1)) +test=$(2) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3)'

TESTS += top_smoke_2x2
.PHONY: test-top_smoke_2x2
test-top_smoke_2x2:
	@scripts/run_test.sh top_smoke_2x2 $(call top_run,SMALL,smoke_2x2,11)

TESTS += top_gemm_int8
.PHONY: test-top_gemm_int8
test-top_gemm_int8:
	@scripts/run_test.sh top_gemm_int8 $(call top_run,SMALL,gemm_int8,12)

TESTS += top_gemm_bf16
.PHONY: test-top_gemm_bf16
test-top_gemm_bf16:
	@scripts/run_test.sh top_gemm_bf16 $(call top_run,SMALL,gemm_bf16,13)

TESTS += top_gemm_fp8
.PHONY: test-top_gemm_fp8
test-top_gemm_fp8:
	@scripts/run_test.sh top_gemm_fp8 $(call top_run,SMALL,gemm_fp8,14)

TESTS += top_nan_a
.PHONY: test-top_nan_a
test-top_nan_a:
	@scripts/run_test.sh top_nan_a $(call top_run,SMALL,nan_a,15)

TESTS += top_faultmap
.PHONY: test-top_faultmap
test-top_faultmap:
	@scripts/run_test.sh top_faultmap $(call top_run,SMALL,faultmap,16)

TESTS += top_desc_errors
.PHONY: test-top_desc_errors
test-top_desc_errors:
	@scripts/run_test.sh top_desc_errors $(call top_run,SMALL,desc_errors,17)

TESTS += top_bus_errors
.PHONY: test-top_bus_errors
test-top_bus_errors:
	@scripts/run_test.sh top_bus_errors $(call top_run,SMALL,bus_errors,18)

TESTS += top_reset
.PHONY: test-top_reset
test-top_reset:
	@scripts/run_test.sh top_reset $(call top_run,SMALL,reset,19)

TESTS += top_ring
.PHONY: test-top_ring
test-top_ring:
	@scripts/run_test.sh top_ring $(call top_run,SMALL,ring,20)

TESTS += top_repair
.PHONY: test-top_repair
test-top_repair:
	@scripts/run_test.sh top_repair $(call top_run,SMALL,repair,22)

TESTS += top_perf_256
.PHONY: test-top_perf_256
test-top_perf_256:
	@scripts/run_test.sh top_perf_256 $(call top_run,FULL,perf_256,21)

# Reduced-size tests added for the review findings
define top_test
$(if $(filter FULL%,$(2)),TESTS_FULL,TESTS) += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1):
	@scripts/run_test.sh top_$(1) $$(call top_run,$(2),$(3),$(4))
endef

$(eval $(call top_test,repair_columns,SMALL,repair_columns,23))
$(eval $(call top_test,ugly,SMALL,ugly,24))
$(eval $(call top_test,poison,SMALL,poison,25))
$(eval $(call top_test,stcount,SMALL,stcount,26))
$(eval $(call top_test,lane_mismatch,SMALL,lane_mismatch,27))
$(eval $(call top_test,small_tiles,SMALL,small_tiles,28))

# Full-size runs, all from the one full build, in make test-full outside the regression
$(eval $(call top_test,gemm_int8_full,FULL,gemm_int8,12))
$(eval $(call top_test,gemm_bf16_full,FULL,gemm_bf16,13))
$(eval $(call top_test,gemm_fp8_full,FULL,gemm_fp8,14))
$(eval $(call top_test,nan_a_full,FULL,nan_a,15))
$(eval $(call top_test,faultmap_full,FULL,faultmap,16))
$(eval $(call top_test,repair_full,FULL,repair,22))
$(eval $(call top_test,repair_cost_full,FULL,repair_cost,29))
$(eval $(call top_test,repair_columns_full,FULL,repair_columns,23))
$(eval $(call top_test,ugly_full,FULL,ugly,24))
$(eval $(call top_test,poison_full,FULL,poison,25))
$(eval $(call top_test,lane_mismatch_full,FULL,lane_mismatch,27))
$(eval $(call top_test,small_tiles_full,FULL,small_tiles,28))

# Review findings without an earlier top-level test
$(eval $(call top_test,tiny_products,SMALL,tiny_products,34))
$(eval $(call top_test,tiny_products_full,FULL,tiny_products,34))
$(eval $(call top_test,transient_cost_full,FULL,transient_cost,35))
$(eval $(call top_test,raw_perf_full,FULL,raw_perf,36))
$(eval $(call top_test,fmap_n256,SMALL,fmap_n256,37))
$(eval $(call top_test,fmap_n256_full,FULL,fmap_n256,37))

# Recovery corner cases
$(eval $(call top_test,two_columns,SMALL,two_columns,38))
$(eval $(call top_test,reset_recover,SMALL,reset_recover,39))

TESTS += model_recover
.PHONY: test-model_recover
test-model_recover:
	@scripts/run_test.sh model_recover bash -c "$(MAKE) --no-print-directory $(BUILD)/model/libmld_model.so && \
	  cd dv/model && python3 test_recover.py ../../$(BUILD)/model/libmld_model.so"

# Window operations: convolution, depthwise convolution, pooling and the residual add
TOP_SMALL_WIN := $(TOP_DIR)/small_win/Vmld_top_tb

# The window stream force needs the window datapath in the design
$(TOP_SMALL_WIN): $(TOP_TB_DEPS)
	@mkdir -p $(TOP_DIR)
	$(call top_build,small_win,-GROWS=8 -GDCOLS=8 -GSPM_KIB=64 -GAW=40 +define+MLD_TB_WIN_FAULT)

# Build it with the others, so that the tests that share it never build it at once
top-build: $(TOP_SMALL_WIN)

# Build the full-size force apart, so that the plain full-size testbench runs without it
TOP_FULL_WIN := $(TOP_DIR)/full_win/Vmld_top_tb

$(TOP_FULL_WIN): $(TOP_TB_DEPS)
	@mkdir -p $(TOP_DIR)
	$(call top_build,full_win,-GROWS=32 -GDCOLS=32 -GSPM_KIB=512 -GAW=40 +define+MLD_TB_WIN_FAULT)

# Build both full-size binaries one after the other before make test-full runs its tests
.PHONY: top-build-full
top-build-full: $(TOP_FULL) $(TOP_FULL_WIN)

TOP_WIN_SMALL := conv_small conv_inf_pad dw pool desc_window residual
TOP_WIN_FULL  := conv_full_int8 conv_full_bf16 conv_full_fp8
TOP_WIN_FORCE := residual_fault dw_lane_fault pool_lane_fault

define top_win_test
$(if $(filter FULL%,$(2)),TESTS_FULL,TESTS) += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1):
	@scripts/run_test.sh top_$(1) $$(call top_run,$(2),$(1),$(3))
endef

$(foreach t,$(TOP_WIN_SMALL),$(eval $(call top_win_test,$(t),SMALL,31)))
$(foreach t,$(TOP_WIN_FULL),$(eval $(call top_win_test,$(t),FULL,32)))
$(foreach t,$(TOP_WIN_FORCE),$(eval $(call top_win_test,$(t),SMALL_WIN,33)))

# The depthwise and pooling lane faults at the full size, in make test-full
$(eval $(call top_test,dw_lane_fault_full,FULL_WIN,dw_lane_fault,33))
$(eval $(call top_test,pool_lane_fault_full,FULL_WIN,pool_lane_fault,33))

# Safety monitor forced faults
TOP_TB_SV += dv/top/mld_top_saf_force.sv
$(TOP_SMALL) $(TOP_FULL) $(TOP_FULL_WIN): dv/top/mld_top_saf_force.sv

TESTS += top_saf_force
.PHONY: test-top_saf_force
test-top_saf_force:
	@scripts/run_test.sh top_saf_force $(call top_run,SMALL,saf_force,21)
