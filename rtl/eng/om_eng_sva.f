+incdir+rtl/include
rtl/eng/om_tnode_sva.sv
rtl/eng/om_leaf_sva.sv
rtl/eng/om_eng_sva.sv
