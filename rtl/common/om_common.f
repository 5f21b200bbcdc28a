+incdir+rtl/common
rtl/common/om_ram_sp.v
rtl/common/om_ram_sp_bank.v
rtl/common/om_ram_dp.v
rtl/common/om_ram_dp_bank.v
rtl/common/om_secded_enc72.v
rtl/common/om_secded_dec72.v
rtl/common/om_fifo.v
rtl/common/om_fifo_ram.v
rtl/common/om_rst_sync.v
rtl/common/om_fall_reg.v
rtl/common/om_delay.v
