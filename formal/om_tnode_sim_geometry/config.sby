[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I include -G TILE_BITS=4 -G WORD_BITS=8 om_delay.v om_tnode.v om_tnode_formal.sv --top om_tnode_formal
prep -top om_tnode_formal

[files]
include/om_defs.vh rtl/include/om_defs.vh
include/om_tnode_ref.vh rtl/include/om_tnode_ref.vh
om_delay.v rtl/common/om_delay.v
om_tnode.v rtl/eng/om_tnode.v
om_tnode_formal.sv formal/om_tnode_formal.sv
