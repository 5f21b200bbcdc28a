# M07: the reset value of level_err_info is seen only while level_err_valid is low.
# Run by dv/mutants/run.py from a folder that holds the clean copy in gold/ and the mutant in gate/.
# The submodules are read as black boxes: they are the same in both copies, and the fault is in om_mem_level.

[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/common/om_fifo.v gold/rtl/common/om_secded_dec72.v gold/rtl/mem/om_mem_ecc.v gold/rtl/mem/om_mem_syndrome.v gold/rtl/mem/om_mem_tile.v gold/rtl/mem/om_mem_sched.v gold/rtl/mem/om_mem_scrub.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/common gold/rtl/mem/om_mem_level.v gold/dv/mutants/proofs/om_mem_level_observed.v
prep -top om_mem_level_observed
flatten

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/common/om_fifo.v gate/rtl/common/om_secded_dec72.v gate/rtl/mem/om_mem_ecc.v gate/rtl/mem/om_mem_syndrome.v gate/rtl/mem/om_mem_tile.v gate/rtl/mem/om_mem_sched.v gate/rtl/mem/om_mem_scrub.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/common gate/rtl/mem/om_mem_level.v gate/dv/mutants/proofs/om_mem_level_observed.v
prep -top om_mem_level_observed
flatten

# the faulty register and the valid bit beside it stay inside one partition, so that the proof sees both
[match *]
gold-nomatch u_level.level_err_info
gate-nomatch u_level.level_err_info
gold-nomatch err_info
gate-nomatch err_info
gold-nomatch u_level.level_err_valid
gate-nomatch u_level.level_err_valid
gold-nomatch err_valid
gate-nomatch err_valid

# one partition per net instead of one per bit, which cuts the run time several times over
[collect om_mem_level_observed]
join *

# The wide crossbar partitions took the sat strategy minutes without structural hashing, so it gives up after
# 10 s and abc's pdr, which hashes the two copies together, proves the rest in full. Both strategies prove a
# partition for every depth or not at all.
[strategy sat]
use sat
depth 4
timeout 10

[strategy pdr]
use sby
engine abc pdr

# The reset value is proved by k-induction with a solver, because the sat strategy was seen to pass a
# reset value change that is visible at the outputs.
[strategy sby]
use sby
pin om_mem_level_observed.level_err_observed
depth 4
engine smtbmc yices
