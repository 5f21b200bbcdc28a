+incdir+rtl/include
rtl/common/om_delay.v
rtl/eng/om_tnode.v
rtl/eng/om_leaf.v
rtl/eng/om_eng.v
