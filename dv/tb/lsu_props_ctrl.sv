// Ownership properties of the control pipe, bound into the testbench.
module lsu_props_ctrl
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lcr_mesi_e [ WAYS-1:0] state_i,
    input logic      [SET_W-1:0] c2_set_o,

    input logic             fill_done_o,
    input logic [SET_W-1:0] fill_done_set_o,
    input logic [WAY_W-1:0] fill_done_way_o,

    input logic             result_valid_o,
    input logic             result_hit_o,
    input logic [WAY_W-1:0] result_way_o,

    input logic                  state_wr_valid_o,
    input logic      [SET_W-1:0] state_wr_set_o,
    input logic      [WAY_W-1:0] state_wr_way_o,
    input lcr_mesi_e             state_wr_state_o
);

  // SHARED CHECKER
  lcr_own_props u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_i),
      .c2_set_o        (c2_set_o),
      .fill_done_o     (fill_done_o),
      .fill_done_set_o (fill_done_set_o),
      .fill_done_way_o (fill_done_way_o),
      .result_valid_o  (result_valid_o),
      .result_hit_o    (result_hit_o),
      .result_way_o    (result_way_o),
      .state_wr_valid_o(state_wr_valid_o),
      .state_wr_set_o  (state_wr_set_o),
      .state_wr_way_o  (state_wr_way_o),
      .state_wr_state_o(state_wr_state_o)
  );

  // STATE WRITES
  p_state_write_c2_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_wr_valid_o |-> state_wr_set_o == c2_set_o);

  p_owner_from_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_props.rise |-> fill_done_o && fill_done_set_o == state_wr_set_o && fill_done_way_o == state_wr_way_o);

  // DRAIN CHECK RESULTS
  p_hit_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && result_hit_o |-> u_props.result_owned);

endmodule

bind lcr_dc_ctrl lsu_props_ctrl u_lsu_props_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .state_i         (state_i),
    .c2_set_o        (c2_set_o),
    .fill_done_o     (fill_done_o),
    .fill_done_set_o (fill_done_set_o),
    .fill_done_way_o (fill_done_way_o),
    .result_valid_o  (result_valid_o),
    .result_hit_o    (result_hit_o),
    .result_way_o    (result_way_o),
    .state_wr_valid_o(state_wr_valid_o),
    .state_wr_set_o  (state_wr_set_o),
    .state_wr_way_o  (state_wr_way_o),
    .state_wr_state_o(state_wr_state_o)
);
