+incdir+rtl/include
rtl/kin/om_kin_sva.sv
