`ifndef OM_SVA_RESET_VH
`define OM_SVA_RESET_VH

// A checker holds off until a clock edge has found its reset low. A random start state can leave the reset high
// before the bench first drives it, and the state checked then is random too. A run that ends before any edge
// found the reset low fails, because its checks never ran.
`define OM_SVA_RESET_SEEN(clock, reset) \
  logic reset_seen; \
  initial reset_seen = 1'b0; \
  always @(posedge clock) if (!(reset)) reset_seen <= 1'b1; \
  final if (!reset_seen) $error("%m: no clock edge found the reset low, so no check ran");

`endif
