# DMA tests

DMA_BUILD := $(BUILD)/dma

TESTS += dma_unit
.PHONY: test-dma_unit
test-dma_unit:
	@scripts/run_test.sh dma_unit bash -c "rm -rf $(DMA_BUILD)/unit && mkdir -p $(DMA_BUILD)/unit && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(DMA_BUILD)/unit --top-module mld_dma_tb \
	  -f rtl/common/common.f rtl/dma/mld_dma_agen.v rtl/dma/mld_dma_ar.v rtl/dma/mld_dma_r.v \
	  rtl/dma/mld_dma_stage.v rtl/dma/mld_dma_aw.v rtl/dma/mld_dma_w.v rtl/dma/mld_dma_b.v rtl/dma/mld_dma_xchk.v rtl/dma/mld_dma_slots.v rtl/dma/mld_dma.v \
	  dv/dma/mld_dma_chk.sv dv/dma/mld_dma_axi_mem.sv dv/dma/mld_dma_tb.sv > $(DMA_BUILD)/unit/build.log && \
	  $(DMA_BUILD)/unit/Vmld_dma_tb +verilator+rand+reset+2 +verilator+seed+5"

LINT_TOPS += mld_dma
