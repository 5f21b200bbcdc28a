+incdir+rtl/include
rtl/top/om_top_sva.sv
