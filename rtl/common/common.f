rtl/common/mld_rst_sync.v
rtl/common/mld_fifo.v
rtl/common/mld_secded_enc.v
rtl/common/mld_secded_dec.v
rtl/common/mld_ram_sp.v
rtl/common/mld_ram_dp.v
rtl/common/mld_fifo_ram.v
