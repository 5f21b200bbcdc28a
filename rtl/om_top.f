+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/om_common.f
rtl/kin/om_kin.v
rtl/dir/om_dir_scrub.v
rtl/dir/om_dir_hash.v
rtl/dir/om_dir_gfmul.v
rtl/dir/om_dir_disp.v
rtl/dir/om_dir_rec.v
rtl/dir/om_dir.v
rtl/spt/om_spt_max4.v
rtl/spt/om_spt.v
rtl/eng/om_tnode.v
rtl/eng/om_leaf.v
rtl/eng/om_eng.v
rtl/mem/om_mem_ecc.v
rtl/mem/om_mem_syndrome.v
rtl/mem/om_mem_tile.v
rtl/mem/om_mem_sched.v
rtl/mem/om_mem_scrub.v
rtl/mem/om_mem_level.v
rtl/mem/om_mem.v
rtl/res/om_res.v
rtl/ecmp/om_ecmp_mix.v
rtl/ecmp/om_ecmp_table.v
rtl/ecmp/om_ecmp.v
rtl/acl/om_acl_queue.v
rtl/acl/om_acl_table.v
rtl/acl/om_acl_level.v
rtl/acl/om_acl_rules.v
rtl/acl/om_acl.v
rtl/upd/om_upd_check.v
rtl/upd/om_upd_track.v
rtl/upd/om_upd_stage.v
rtl/upd/om_upd_chan.v
rtl/upd/om_upd_flip.v
rtl/upd/om_upd_fetch.v
rtl/upd/om_upd_acl.v
rtl/upd/om_upd_dec.v
rtl/upd/om_upd_seq.v
rtl/upd/om_upd_cpl.v
rtl/upd/om_upd_ctl.v
rtl/upd/om_upd.v
rtl/csr/om_csr.v
rtl/top/om_top.v
