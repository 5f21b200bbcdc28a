[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I include om_secded_enc72.v om_secded_dec72.v om_secded_formal.sv --top om_secded_formal
prep -top om_secded_formal

[files]
include/om_secded.vh rtl/common/om_secded.vh
om_secded_enc72.v rtl/common/om_secded_enc72.v
om_secded_dec72.v rtl/common/om_secded_dec72.v
om_secded_formal.sv formal/om_secded_formal.sv
