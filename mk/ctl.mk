# Recovery, post-processor and safety monitor

CTL_BUILD := $(BUILD)/ctl
CTL_SMALL := -GROWS=8 -GDCOLS=8 -GSPM_KIB=64

TESTS += vpu_unit
.PHONY: test-vpu_unit
test-vpu_unit:
	@scripts/run_test.sh vpu_unit bash -c "set -e; mkdir -p $(CTL_BUILD)/vpu && \
	  echo '[vpu] generating cases' && \
	  python3 dv/vpu/gen_vpu_cases.py --dcols 8 --tiles 240 --seed 7 --out $(CTL_BUILD)/vpu/cases.txt && \
	  echo '[vpu] building' && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(CTL_BUILD)/vpu/obj --top-module mld_vpu_tb \
	    rtl/common/mld_fifo.v rtl/common/mld_ram_sp.v rtl/common/mld_ram_dp.v rtl/common/mld_fifo_ram.v \
	    rtl/pea/mld_pea_fma.v \
	    rtl/chk/mld_chk_cmp.v rtl/vpu/*.v rtl/saf/mld_saf_sh_tend.v rtl/vpu/mld_vpu_chk_bind.sv rtl/vpu/mld_vpu_wpar_chk_bind.sv \
	    rtl/common/mld_fifo_ram_chk_bind.sv dv/vpu/mld_vpu_tb.sv && \
	  $(CTL_BUILD)/vpu/obj/Vmld_vpu_tb +cases=$(CTL_BUILD)/vpu/cases.txt +verilator+rand+reset+2 +verilator+seed+9"

LINT_TOPS += mld_rcv mld_vpu mld_saf

TESTS += rcv_unit
.PHONY: test-rcv_unit
test-rcv_unit:
	@scripts/run_test.sh rcv_unit bash -c "set -e; mkdir -p $(CTL_BUILD)/rcv && \
	  echo '[rcv] building' && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(CTL_BUILD)/rcv/obj --top-module mld_rcv_tb $(CTL_SMALL) \
	    rtl/rcv/*.v rtl/rcv/mld_rcv_chk_bind.sv dv/rcv/mld_rcv_tb.sv && \
	  $(CTL_BUILD)/rcv/obj/Vmld_rcv_tb +verilator+rand+reset+2 +verilator+seed+3"

TESTS += saf_unit
.PHONY: test-saf_unit
test-saf_unit:
	@scripts/run_test.sh saf_unit bash -c "set -e; mkdir -p $(CTL_BUILD)/saf && \
	  echo '[saf] building' && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(CTL_BUILD)/saf/obj --top-module mld_saf_tb -GROWS=8 -GDCOLS=8 -GSPM_KIB=64 \
	    rtl/saf/*.v rtl/cmd/mld_cmd_job.v rtl/feed/mld_feed_seq.v rtl/rcv/mld_rcv_fsm.v \
	    rtl/dma/mld_dma_ar.v rtl/dma/mld_dma_r.v rtl/dma/mld_dma_aw.v rtl/dma/mld_dma_w.v rtl/dma/mld_dma_b.v \
	    rtl/common/mld_fifo.v rtl/common/mld_ram_sp.v rtl/saf/mld_saf_chk_bind.sv dv/rcv/mld_saf_tb.sv && \
	  $(CTL_BUILD)/saf/obj/Vmld_saf_tb +verilator+rand+reset+2 +verilator+seed+4"
