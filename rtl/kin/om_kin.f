+incdir+rtl/include
rtl/kin/om_kin.v
