[options]
mode prove
timeout 600
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top mld_saf -G ROWS=8 -G DCOLS=8 -G SPM_KIB=64 mld_saf.v mld_saf_alarm.v mld_saf_shadow.v mld_saf_sh_issue.v mld_saf_sh_slot.v mld_saf_sh_tend.v mld_saf_stq.v mld_saf_tcnt.v mld_saf_drain.v mld_cmd_job.v mld_feed_seq.v mld_rcv_fsm.v mld_dma_ar.v mld_dma_r.v mld_dma_aw.v mld_dma_w.v mld_dma_b.v mld_fifo.v mld_ram_sp.v mld_saf_chk_bind.sv formal_reset.sv saf_bind.sv
prep -top mld_saf

[files]
../rtl/include/
../rtl/saf/mld_saf.v
../rtl/saf/mld_saf_alarm.v
../rtl/saf/mld_saf_shadow.v
../rtl/saf/mld_saf_sh_issue.v
../rtl/saf/mld_saf_sh_slot.v
../rtl/saf/mld_saf_sh_tend.v
../rtl/saf/mld_saf_stq.v
../rtl/saf/mld_saf_tcnt.v
../rtl/saf/mld_saf_drain.v
../rtl/cmd/mld_cmd_job.v
../rtl/feed/mld_feed_seq.v
../rtl/rcv/mld_rcv_fsm.v
../rtl/dma/mld_dma_ar.v
../rtl/dma/mld_dma_r.v
../rtl/dma/mld_dma_aw.v
../rtl/dma/mld_dma_w.v
../rtl/dma/mld_dma_b.v
../rtl/common/mld_fifo.v
../rtl/common/mld_ram_sp.v
../rtl/saf/mld_saf_chk_bind.sv
formal_reset.sv
saf_bind.sv
