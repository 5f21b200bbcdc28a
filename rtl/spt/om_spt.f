+incdir+rtl/include
-f rtl/common/om_common.f
rtl/dir/om_dir_scrub.v
rtl/spt/om_spt_max4.v
rtl/spt/om_spt.v
