+incdir+rtl/include
rtl/upd/om_upd_sva.sv
rtl/upd/om_upd_order_sva.sv
