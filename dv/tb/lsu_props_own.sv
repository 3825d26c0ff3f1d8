// Line ownership properties of the data cache, bound into the testbench.
module lsu_props_own
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Drain and atomic data writes, with the state of the way each one writes
    input logic      drain_wr_valid_i,
    input logic      drain_wr_gnt_i,
    input lcr_mesi_e drain_wr_state_i,
    input logic      drain_wr2_valid_i,
    input logic      drain_wr2_gnt_i,
    input lcr_mesi_e drain_wr2_state_i,

    // State write of the control pipe, with the state that it replaces
    input logic                  state_wr_valid_i,
    input logic      [SET_W-1:0] state_wr_set_i,
    input logic      [WAY_W-1:0] state_wr_way_i,
    input lcr_mesi_e             state_wr_state_i,
    input lcr_mesi_e             state_wr_old_i,
    input logic                  fill_done_i,
    input logic      [SET_W-1:0] fill_done_set_i,
    input logic      [WAY_W-1:0] fill_done_way_i
);

  // STORE DATA ONLY INTO M
  // Store, drain and atomic data reach the data RAMs only through the two drain write slots.
  p_store_write_in_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_wr_valid_i && drain_wr_gnt_i |-> drain_wr_state_i == MESI_M);

  p_store_write2_in_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_wr2_valid_i && drain_wr2_gnt_i |-> drain_wr2_state_i == MESI_M);

  // OWNERSHIP ONLY FROM A GRANT
  // A way in I or S becomes E or M only by the tag write of a fill, so after a probe has taken a line to S or
  // I no write can use it before a new acquire has been granted.
  logic rise;

  assign rise = state_wr_valid_i && state_wr_state_i inside {MESI_E, MESI_M} &&
      state_wr_old_i inside {MESI_I, MESI_S};

  p_owner_from_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rise |-> fill_done_i && fill_done_set_i == state_wr_set_i && fill_done_way_i == state_wr_way_i);

  // REPORT
  int unsigned writes_q;
  int unsigned rises_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= 0;
      rises_q  <= 0;
    end else begin
      writes_q <= writes_q + int'(drain_wr_valid_i && drain_wr_gnt_i) +
          int'(drain_wr2_valid_i && drain_wr2_gnt_i);
      if (rise) rises_q <= rises_q + 1;
    end
  end

  final
    $display(
        "[%m] %0d store data writes into M, %0d ways raised to E or M by fills", writes_q, rises_q
    );

endmodule

bind lcr_dc lsu_props_own u_lsu_props_own (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .drain_wr_valid_i (drain_wr_valid),
    .drain_wr_gnt_i   (drain_wr_gnt),
    .drain_wr_state_i (u_tag.state_q[drain_wr_set][drain_wr_way]),
    .drain_wr2_valid_i(drain_wr2_valid),
    .drain_wr2_gnt_i  (drain_wr2_gnt),
    .drain_wr2_state_i(u_tag.state_q[drain_wr2_set][drain_wr2_way]),
    .state_wr_valid_i (state_wr_valid[0]),
    .state_wr_set_i   (state_wr_set[0]),
    .state_wr_way_i   (state_wr_way[0]),
    .state_wr_state_i (state_wr_state[0]),
    .state_wr_old_i   (u_tag.state_q[state_wr_set[0]][state_wr_way[0]]),
    .fill_done_i      (fill_done),
    .fill_done_set_i  (fill_done_set),
    .fill_done_way_i  (fill_done_way)
);
