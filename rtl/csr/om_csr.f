+incdir+rtl/include
-f rtl/common/om_common.f
rtl/csr/om_csr.v
