[tasks]
flops_depth4
flops_depth8
ram_depth4
ram_depth8

[options]
mode prove
flops_depth4: depth 8
flops_depth8: depth 12
ram_depth4: depth 10
ram_depth8: depth 14

[engines]
abc pdr

[script]
flops_depth4: read_slang -DFORMAL -G USE_RAM=0 -G DEPTH_BITS=2 om_fifo.v om_fifo_ram.v om_ram_dp.v om_ram_dp_bank.v om_fifo_formal.sv --top om_fifo_formal
flops_depth8: read_slang -DFORMAL -G USE_RAM=0 -G DEPTH_BITS=3 om_fifo.v om_fifo_ram.v om_ram_dp.v om_ram_dp_bank.v om_fifo_formal.sv --top om_fifo_formal
ram_depth4: read_slang -DFORMAL -G USE_RAM=1 -G DEPTH_BITS=2 om_fifo.v om_fifo_ram.v om_ram_dp.v om_ram_dp_bank.v om_fifo_formal.sv --top om_fifo_formal
ram_depth8: read_slang -DFORMAL -G USE_RAM=1 -G DEPTH_BITS=3 om_fifo.v om_fifo_ram.v om_ram_dp.v om_ram_dp_bank.v om_fifo_formal.sv --top om_fifo_formal
prep -top om_fifo_formal

[files]
om_fifo.v rtl/common/om_fifo.v
om_fifo_ram.v rtl/common/om_fifo_ram.v
om_ram_dp.v rtl/common/om_ram_dp.v
om_ram_dp_bank.v rtl/common/om_ram_dp_bank.v
om_fifo_formal.sv formal/om_fifo_formal.sv
om_ram_macros.vh rtl/common/om_ram_macros.vh
