+incdir+rtl/include
rtl/common/om_fifo_sva.sv
rtl/common/om_fifo_ram_sva.sv
rtl/common/om_fifo_order_sva.sv
