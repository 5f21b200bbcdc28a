+incdir+rtl/include
+incdir+rtl/common
rtl/acl/om_acl_queue_sva.sv
rtl/acl/om_acl_table_sva.sv
rtl/acl/om_acl_level_sva.sv
rtl/acl/om_acl_rules_sva.sv
rtl/acl/om_acl_sva.sv
