+incdir+rtl/include
-f rtl/common/om_common.f
rtl/res/om_res.v
