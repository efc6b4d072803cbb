[options]
mode cover
timeout 600
depth 24
# Writing the VCD of a 24-step trace of mld_dma takes longer than the time limit
vcd off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include --top mld_dma -G SPM_KIB=64 -G AW=40 mld_dma.v mld_dma_agen.v mld_dma_ar.v mld_dma_aw.v mld_dma_b.v mld_dma_r.v mld_dma_slots.v mld_dma_stage.v mld_dma_w.v mld_dma_xchk.v mld_fifo.v mld_ram_sp.v formal_reset.sv dma_release_chk.sv dma_bind.sv
prep -top mld_dma

[files]
../rtl/include/
../rtl/dma/mld_dma.v
../rtl/dma/mld_dma_agen.v
../rtl/dma/mld_dma_ar.v
../rtl/dma/mld_dma_aw.v
../rtl/dma/mld_dma_b.v
../rtl/dma/mld_dma_r.v
../rtl/dma/mld_dma_slots.v
../rtl/dma/mld_dma_stage.v
../rtl/dma/mld_dma_w.v
../rtl/dma/mld_dma_xchk.v
../rtl/common/mld_fifo.v
../rtl/common/mld_ram_sp.v
formal_reset.sv
dma_release_chk.sv
dma_bind.sv
