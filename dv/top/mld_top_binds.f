// Bound checkers of the top-level testbench
rtl/common/mld_fifo_ram_chk_bind.sv
rtl/cmd/mld_cmd_chk_bind.sv
dv/dma/mld_dma_chk.sv
dv/spm/mld_spm_chk.sv
rtl/feed/mld_feed_chk_bind.sv
rtl/feed/mld_feed_win_chk_bind.sv
rtl/cse/mld_cse_chk_bind.sv
rtl/cse/mld_cse_win_chk_bind.sv
rtl/pea/mld_pea_chk.sv
rtl/acc/mld_acc_bind.sv
rtl/chk/mld_chk_bind.sv
rtl/rcv/mld_rcv_chk_bind.sv
rtl/vpu/mld_vpu_chk_bind.sv
rtl/vpu/mld_vpu_wpar_chk_bind.sv
rtl/saf/mld_saf_chk_bind.sv
