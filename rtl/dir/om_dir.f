+incdir+rtl/include
-f rtl/common/om_common.f
rtl/dir/om_dir_hash.v
rtl/dir/om_dir_gfmul.v
rtl/dir/om_dir_disp.v
rtl/dir/om_dir_rec.v
rtl/dir/om_dir_scrub.v
rtl/dir/om_dir.v
