[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I include om_kin.v om_kin_formal.sv --top om_kin_formal
prep -top om_kin_formal

[files]
include/om_defs.vh rtl/include/om_defs.vh
include/om_acl_defs.vh rtl/include/om_acl_defs.vh
om_kin.v rtl/kin/om_kin.v
om_kin_formal.sv formal/om_kin_formal.sv
