// Ownership properties of the control pipe's state writes and drain check results.
module lcr_own_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lcr_mesi_e [ WAYS-1:0] state_i,  // C2, state of the C2 set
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

  lcr_mesi_e old_state;
  logic      rise;
  logic      result_owned;

  assign old_state = state_i[state_wr_way_o];
  assign rise = state_wr_valid_o && state_wr_state_o inside {MESI_E, MESI_M} && old_state inside {MESI_I, MESI_S};
  assign result_owned = state_i[result_way_o] == MESI_M ||
      (state_wr_valid_o && state_wr_set_o == c2_set_o && state_wr_way_o == result_way_o &&
       state_wr_state_o == MESI_M);

`ifdef FORMAL
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == reset_seen_q);
`endif

  // PROPERTIES
  // The control pipe writes the state of its C2 set only.
  a_state_write_c2_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !state_wr_valid_o || state_wr_set_o == c2_set_o);

  // A way goes from I or S to E or M only by the tag write of a fill.
  a_owner_from_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rise || (fill_done_o && fill_done_set_o == state_wr_set_o && fill_done_way_o == state_wr_way_o));

  // A drain check hits only a way that is in M or is written M in the same cycle.
  a_hit_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(result_valid_o && result_hit_o) || result_owned);

  // COVERS
  c_fill_raises :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rise);
  c_hit_in_e :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && result_hit_o && state_i[result_way_o] == MESI_E);
  c_probe_lowers :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_wr_valid_o && !fill_done_o && old_state == MESI_M && state_wr_state_o inside {MESI_S, MESI_I});

endmodule
