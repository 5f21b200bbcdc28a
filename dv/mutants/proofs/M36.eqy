# M36: the register block reads none of the counter increments that the faulty line moves, because the
# corrected, uncorrectable and scrub-pass counters count error events and scrub passes.
# Run by dv/mutants/run.py from a folder that holds the clean copy in gold/ and the mutant in gate/.
# Every block but the register block is read as a black box: they are the same in both copies.

[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/common/om_rst_sync.v gold/rtl/common/om_delay.v gold/rtl/kin/om_kin.v gold/rtl/dir/om_dir.v gold/rtl/spt/om_spt.v gold/rtl/eng/om_eng.v gold/rtl/mem/om_mem.v gold/rtl/res/om_res.v gold/rtl/upd/om_upd.v gold/rtl/ecmp/om_ecmp.v gold/rtl/ecmp/om_ecmp_mix.v gold/rtl/acl/om_acl.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/common gold/rtl/csr/om_csr.v gold/rtl/top/om_top.v
prep -top om_top
flatten

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/common/om_rst_sync.v gate/rtl/common/om_delay.v gate/rtl/kin/om_kin.v gate/rtl/dir/om_dir.v gate/rtl/spt/om_spt.v gate/rtl/eng/om_eng.v gate/rtl/mem/om_mem.v gate/rtl/res/om_res.v gate/rtl/upd/om_upd.v gate/rtl/ecmp/om_ecmp.v gate/rtl/ecmp/om_ecmp_mix.v gate/rtl/acl/om_acl.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/common gate/rtl/csr/om_csr.v gate/rtl/top/om_top.v
prep -top om_top
flatten

# the moved driver leaves one increment undriven, so the increments are not matched between the copies
[match *]
gold-nomatch csr_cnt_inc
gate-nomatch csr_cnt_inc
gold-nomatch u_csr.csr_cnt_inc
gate-nomatch u_csr.csr_cnt_inc

# one partition per net instead of one per bit
[collect om_top]
join *

[strategy sat]
use sat
depth 2
