# M68: the reset value of rules_poison_s51 reaches the answer only beside a valid bit, and the valid bits of
# stages 51 to 53 reset low, so the status and rule number at stage 54 never see it.
# Run by dv/mutants/run.py from a folder that holds the clean copy in gold/ and the mutant in gate/.
# The rule table and the delay lines are read as black boxes: they are the same in both copies.

[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/common/om_delay.v gold/rtl/acl/om_acl_table.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/common gold/rtl/acl/om_acl_rules.v
prep -top om_acl_rules
flatten

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/common/om_delay.v gate/rtl/acl/om_acl_table.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/common gate/rtl/acl/om_acl_rules.v
prep -top om_acl_rules
flatten

# the poison and valid bits of stages 51 to 53 stay inside one partition with the answer
[match *]
gold-nomatch rules_poison_s51
gate-nomatch rules_poison_s51
gold-nomatch rules_poison_s52
gate-nomatch rules_poison_s52
gold-nomatch rules_poison_s53
gate-nomatch rules_poison_s53
gold-nomatch rules_valid_s51
gate-nomatch rules_valid_s51
gold-nomatch rules_valid_s52
gate-nomatch rules_valid_s52
gold-nomatch rules_valid_s53
gate-nomatch rules_valid_s53

# one partition per net instead of one per bit
[collect om_acl_rules]
join *

# Every partition but the answer's is one register deep, so sat proves it at depth 1. The wide prefix and mask
# partitions take it under a minute each, where abc's pdr had not finished after ten minutes. A partition that sat
# gives up on falls to the answer's strategy below.
[strategy sat]
use sat
depth 1
timeout 120

# The answer's partitions hold the faulty register and are proved by k-induction with a solver, because the
# sat strategy was seen to pass a reset value change that is visible at the outputs. At depth 6 the base case
# reaches the answer after a reset, so a visible change of a reset value fails the proof.
[strategy answer]
use sby
pin om_acl_rules.rules_status_s54
pin om_acl_rules.rules_rule_s54
depth 6
engine smtbmc yices
