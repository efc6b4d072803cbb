# Common modules

COMMON_SRCS := $(shell cat rtl/common/common.f)

TESTS += common_secded
.PHONY: test-common_secded
test-common_secded:
	@scripts/run_test.sh common_secded bash -c "rm -rf $(BUILD)/common/secded && mkdir -p $(BUILD)/common/secded && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(BUILD)/common/secded --top-module mld_secded_tb \
	  rtl/common/mld_secded_enc.v rtl/common/mld_secded_dec.v dv/spm/mld_secded_tb.sv > $(BUILD)/common/secded/build.log && \
	  $(BUILD)/common/secded/Vmld_secded_tb +verilator+rand+reset+2 +verilator+seed+11"


TESTS += common_fifo
.PHONY: test-common_fifo
test-common_fifo:
	@scripts/run_test.sh common_fifo bash -c "rm -rf $(BUILD)/common/fifo && mkdir -p $(BUILD)/common/fifo && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(BUILD)/common/fifo --top-module mld_fifo_tb -DMLD_FIFO_TB_RAM \
	  rtl/common/mld_fifo.v rtl/common/mld_ram_dp.v rtl/common/mld_fifo_ram.v \
	  rtl/common/mld_fifo_ram_chk_bind.sv dv/spm/mld_fifo_tb.sv > $(BUILD)/common/fifo/build.log && \
	  $(BUILD)/common/fifo/Vmld_fifo_tb +verilator+rand+reset+2 +verilator+seed+3"

LINT_TOPS += mld_rst_sync mld_fifo mld_secded_enc mld_secded_dec mld_ram_sp mld_ram_dp mld_fifo_ram
