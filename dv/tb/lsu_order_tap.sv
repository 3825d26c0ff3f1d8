// Load queue wake and flush inputs, seen by the ordering tests through the unit's own ports.
package lsu_order_tap_pkg;
  bit fill_now;  // an MSHR fill wakes its loads in this cycle
  bit flush_now;  // the LSU applies a flush in this cycle
endpackage

module lsu_lq_tap
  import lcr_pkg::*;
(
    input lcr_wake_t wake_i,
    input logic      flush_valid_i
);
  always_comb begin
    lsu_order_tap_pkg::fill_now  = wake_i.fill_valid;
    lsu_order_tap_pkg::flush_now = flush_valid_i;
  end
endmodule

`ifndef LCR_GATES
bind lcr_lq lsu_lq_tap u_order_tap (
    .wake_i       (wake_i),
    .flush_valid_i(flush_valid_i)
);
`endif
