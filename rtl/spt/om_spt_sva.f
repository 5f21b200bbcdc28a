+incdir+rtl/include
rtl/spt/om_spt_sva.sv
