+incdir+rtl/include
rtl/res/om_res_sva.sv
