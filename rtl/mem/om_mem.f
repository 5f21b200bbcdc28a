+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/om_common.f
rtl/mem/om_mem_ecc.v
rtl/mem/om_mem_syndrome.v
rtl/mem/om_mem_tile.v
rtl/mem/om_mem_sched.v
rtl/mem/om_mem_scrub.v
rtl/mem/om_mem_level.v
rtl/mem/om_mem.v
