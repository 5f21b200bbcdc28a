[tasks]
pipeline
root
level
rules

[options]
mode prove
pipeline: depth 8

[engines]
pipeline: smtbmc yices
root: abc pdr
level: abc pdr
rules: abc pdr

[script]
pipeline: read_slang -DFORMAL --unroll-limit 200000 -I include -G ACL_WORD_BITS=2 -G ACL_ROW_BITS=1 -f acl.f om_ram_sp_free.sv om_acl_formal.sv --top om_acl_formal
pipeline: cutpoint w:dut.walk_poison w:dut.walk_pending w:dut.walk_level w:dut.walk_ref w:dut.walk_block w:dut.walk_row w:dut.walk_banks
pipeline: cutpoint w:*.table_commit_ready w:*.table_posted_ready
root: read_slang -DFORMAL -I include -G BANK_BITS=0 -G ROW_BITS=7 -G CODEWORDS=1 -G POSTED=0 -f table.f --top om_acl_table_formal
level: read_slang -DFORMAL -I include -G BANK_BITS=0 -G ROW_BITS=2 -G CODEWORDS=4 -G POSTED=1 -f table.f --top om_acl_table_formal
rules: read_slang -DFORMAL -I include -G BANK_BITS=4 -G ROW_BITS=1 -G CODEWORDS=6 -G POSTED=1 -f table.f --top om_acl_table_formal
~pipeline: cutpoint w:dut.table_dec_single w:dut.table_dec_double w:dut.table_scrub_single w:dut.table_scrub_double
opt_clean
memory_map
opt_clean
simplemap
opt_clean
pipeline: prep -top om_acl_formal
~pipeline: prep -top om_acl_table_formal
setundef -undriven -anyseq

[files]
include/om_defs.vh rtl/include/om_defs.vh
include/om_regs.vh rtl/include/om_regs.vh
include/om_acl_defs.vh rtl/include/om_acl_defs.vh
include/om_secded.vh rtl/common/om_secded.vh
om_delay.v rtl/common/om_delay.v
om_fifo.v rtl/common/om_fifo.v
om_secded_enc72.v rtl/common/om_secded_enc72.v
om_secded_dec72.v rtl/common/om_secded_dec72.v
om_dir_scrub.v rtl/dir/om_dir_scrub.v
om_acl_queue.v rtl/acl/om_acl_queue.v
om_acl_table.v rtl/acl/om_acl_table.v
om_acl_level.v rtl/acl/om_acl_level.v
om_acl_rules.v rtl/acl/om_acl_rules.v
om_fall_reg_pass.sv
om_acl.v rtl/acl/om_acl.v
om_ram_sp_free.sv formal/om_ram_sp_free.sv
om_fall_reg_pass.sv formal/om_fall_reg_pass.sv
om_acl_formal.sv formal/om_acl_formal.sv
om_acl_table_formal.sv formal/om_acl_table_formal.sv

[file table.f]
om_fifo.v
om_secded_enc72.v
om_secded_dec72.v
om_dir_scrub.v
om_acl_queue.v
om_acl_table.v
om_ram_sp_free.sv
om_acl_table_formal.sv

[file acl.f]
om_delay.v
om_fifo.v
om_secded_enc72.v
om_secded_dec72.v
om_dir_scrub.v
om_acl_queue.v
om_acl_table.v
om_acl_level.v
om_acl_rules.v
om_fall_reg_pass.sv
om_acl.v
