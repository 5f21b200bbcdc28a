+incdir+rtl/include
-f rtl/common/om_common.f
rtl/dir/om_dir_scrub.v
rtl/mem/om_mem_syndrome.v
rtl/ecmp/om_ecmp_mix.v
rtl/ecmp/om_ecmp_table.v
rtl/ecmp/om_ecmp.v
