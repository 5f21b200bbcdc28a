-f rtl/common/om_common_sva.f
-f rtl/kin/om_kin_sva.f
-f rtl/dir/om_dir_sva.f
-f rtl/spt/om_spt_sva.f
-f rtl/eng/om_eng_sva.f
-f rtl/mem/om_mem_sva.f
-f rtl/res/om_res_sva.f
-f rtl/ecmp/om_ecmp_sva.f
-f rtl/acl/om_acl_sva.f
-f rtl/upd/om_upd_sva.f
-f rtl/csr/om_csr_sva.f
-f rtl/top/om_top_sva.f
