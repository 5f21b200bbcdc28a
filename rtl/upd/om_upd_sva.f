+incdir+rtl/include
rtl/upd/om_upd_sva.sv
