# M88: the staging slots compare only the difference of two epochs, so a different reset value of the
# epoch counter shifts every stored epoch alike and changes no write, commit or their order.
# Run by dv/mutants/run.py from a folder that holds the clean copy in gold/ and the mutant in gate/.
# The fault is in om_upd_stage, which is proved alone at its own ports.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/upd/om_upd_stage.v
prep -top om_upd_stage
memory_map
opt_clean
flatten

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/upd/om_upd_stage.v
prep -top om_upd_stage
memory_map
opt_clean
flatten

# Every net that carries an epoch differs between the copies, so the counter, both slot memories and
# their heads stay inside the partitions of the outputs.
[match *]
gold-nomatch epoch_q
gate-nomatch epoch_q
gold-nomatch slot_q*
gate-nomatch slot_q*
gold-nomatch post_q*
gate-nomatch post_q*
gold-nomatch entry_in
gate-nomatch entry_in
gold-nomatch slot_head
gate-nomatch slot_head
gold-nomatch post_head
gate-nomatch post_head

[collect om_upd_stage]
join *

# the relation between the stored epochs holds for every depth, which abc's pdr finds
[strategy pdr]
use sby
engine abc pdr
