+incdir+rtl/include
-f rtl/common/om_common.f
rtl/dir/om_dir_scrub.v
rtl/acl/om_acl_queue.v
rtl/acl/om_acl_table.v
rtl/acl/om_acl_level.v
rtl/acl/om_acl_rules.v
rtl/acl/om_acl.v
