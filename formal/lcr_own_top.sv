// Proof harness of the control pipe's state writes with their ownership properties.
module lcr_own_top
  import lcr_pkg::*;
#(
    localparam int unsigned SLOT_W = 4  // sixteen drain slots, as in the cache
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fill_valid_i,
    input logic [LINE_ADDR_W-1:0] fill_line_i,
    input logic [WAY_W-1:0] fill_way_i,
    input lcr_mesi_e fill_state_i,
    input logic fill_repair_i,
    input logic probe_valid_i,
    input logic [LINE_ADDR_W-1:0] probe_line_i,
    input lcr_prb_op_e probe_op_i,
    input logic probe_cancel_i,
    input logic probe_repair_valid_i,
    input logic [SET_W-1:0] probe_repair_set_i,
    input logic repair_valid_i,
    input logic [SET_W-1:0] repair_set_i,
    input logic [TAG_ROW_W-1:0] repair_row_i,
    input logic [WAYS-1:0] repair_error_i,
    input logic [WAYS-1:0] repair_lost_i,
    input logic [WAYS-1:0][TAG_ECC_W-1:0] repair_syndrome_i,
    input logic [WAYS-1:0][TAG_W-1:0] repair_tag_i,
    input logic scrub_valid_i,
    input logic [SET_W-1:0] scrub_set_i,
    input logic [WAY_W-1:0] scrub_way_i,
    input logic check_valid_i,
    input logic [SLOT_W-1:0] check_slot_i,
    input logic [LINE_ADDR_W-1:0] check_line_i,
    input logic [TAG_ROW_W-1:0] tag_row_i,
    input lcr_mesi_e [WAYS-1:0] c1_state_i,
    input lcr_mesi_e [WAYS-1:0] state_i
);

  logic fill_done;
  logic [SET_W-1:0] fill_done_set;
  logic [WAY_W-1:0] fill_done_way;
  logic result_valid;
  logic result_hit;
  logic [WAY_W-1:0] result_way;
  logic [SET_W-1:0] c2_set;
  logic state_wr_valid;
  logic [SET_W-1:0] state_wr_set;
  logic [WAY_W-1:0] state_wr_way;
  lcr_mesi_e state_wr_state;

  lcr_dc_ctrl #(
      .SLOT_W(SLOT_W)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fill_valid_i(fill_valid_i),
      .fill_ready_o(),
      .fill_line_i(fill_line_i),
      .fill_way_i(fill_way_i),
      .fill_state_i(fill_state_i),
      .fill_repair_i(fill_repair_i),
      .fill_done_o(fill_done),
      .fill_pass_o(),
      .fill_done_set_o(fill_done_set),
      .fill_done_way_o(fill_done_way),
      .probe_valid_i(probe_valid_i),
      .probe_ready_o(),
      .probe_line_i(probe_line_i),
      .probe_op_i(probe_op_i),
      .probe_cancel_i(probe_cancel_i),
      .probe_done_o(),
      .probe_had_o(),
      .probe_set_o(),
      .probe_way_o(),
      .probe_repair_valid_i(probe_repair_valid_i),
      .probe_repair_ready_o(),
      .probe_repair_set_i(probe_repair_set_i),
      .repair_valid_i(repair_valid_i),
      .repair_ready_o(),
      .repair_set_i(repair_set_i),
      .repair_rd_o(),
      .copy_rd_set_o(),
      .repair_bypass_o(),
      .repair_row_i(repair_row_i),
      .repair_error_i(repair_error_i),
      .repair_lost_i(repair_lost_i),
      .repair_syndrome_i(repair_syndrome_i),
      .repair_tag_i(repair_tag_i),
      .lost_dirty_o(),
      .lost_any_o(),
      .tag_bad_o(),
      .probe_tag_bad_o(),
      .tag_event_o(),
      .scrub_valid_i(scrub_valid_i),
      .scrub_ready_o(),
      .scrub_set_i(scrub_set_i),
      .scrub_way_i(scrub_way_i),
      .scrub_done_o(),
      .scrub_present_o(),
      .check_valid_i(check_valid_i),
      .check_ready_o(),
      .check_slot_i(check_slot_i),
      .check_line_i(check_line_i),
      .result_valid_o(result_valid),
      .result_slot_o(),
      .result_hit_o(result_hit),
      .result_way_o(result_way),
      .miss_valid_o(),
      .miss_line_o(),
      .miss_shared_o(),
      .miss_way_o(),
      .c2_tag_o(),
      .c2_valid_o(),
      .c2_set_o(c2_set),
      .c2_match_o(),
      .c2_tag_match_o(),
      .check_busy_o(),
      .check_busy_line_o(),
      .tag_rd_valid_o(),
      .tag_rd_set_o(),
      .tag_row_i(tag_row_i),
      .state_set_o(),
      .c1_state_i(c1_state_i),
      .state_i(state_i),
      .state_wr_valid_o(state_wr_valid),
      .state_wr_set_o(state_wr_set),
      .state_wr_way_o(state_wr_way),
      .state_wr_state_o(state_wr_state),
      .tag_wr_valid_o(),
      .tag_wr_set_o(),
      .tag_wr_row_o()
  );

  lcr_own_props u_own_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_i(state_i),
      .fill_done_o(fill_done),
      .fill_done_set_o(fill_done_set),
      .fill_done_way_o(fill_done_way),
      .result_valid_o(result_valid),
      .result_hit_o(result_hit),
      .result_way_o(result_way),
      .state_wr_valid_o(state_wr_valid),
      .state_wr_set_o(state_wr_set),
      .state_wr_way_o(state_wr_way),
      .state_wr_state_o(state_wr_state),
      .c2_set_o(c2_set)
  );

endmodule
