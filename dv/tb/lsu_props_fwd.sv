// Forwarding properties of the store queue search, bound into the testbench.
module lsu_props_fwd
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [SQ_DEPTH-1:0]                  cand_i,
    input logic         [SQ_DEPTH-1:0]                  fwd_ok_i,
    input logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line_i,
    input logic         [SQ_DEPTH-1:0][ LINE_BYTES-1:0] mask_i,
    input logic         [SQ_DEPTH-1:0]                  high_valid_i,
    input logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line_i,
    input logic         [SQ_DEPTH-1:0][     XLEN/8-1:0] high_mask_i,
    input logic         [SQ_DEPTH-1:0]                  poison_i,
    input sq_idx_t                                      head_i,
    input logic         [SQ_DEPTH-1:0]                  above_head_i,
    input lcr_fwd_req_t                                 req_i,
    input lcr_fwd_rsp_t                                 rsp_o
);

  // SHARED CHECKER
  lcr_fwd_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (cand_i),
      .fwd_ok_i    (fwd_ok_i),
      .line_i      (line_i),
      .mask_i      (mask_i),
      .high_valid_i(high_valid_i),
      .high_line_i (high_line_i),
      .high_mask_i (high_mask_i),
      .poison_i    (poison_i),
      .head_i      (head_i),
      .above_head_i(above_head_i),
      .req_i       (req_i),
      .rsp_o       (rsp_o)
  );

  // YOUNGEST OLDER STORE
  p_fwd_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_props.plain |=> rsp_o == $past(
      u_props.expected
  ));

  // REPORT
  int unsigned forwards_q;
  int unsigned replays_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwards_q <= 0;
      replays_q  <= 0;
    end else if (u_props.checked_q) begin
      if (|rsp_o.mask) forwards_q <= forwards_q + 1;
      if (rsp_o.replay) replays_q <= replays_q + 1;
    end
  end

  final
    $display(
        "[%m] %0d forwards and %0d replays checked against the youngest older store",
        forwards_q,
        replays_q
    );

endmodule

bind lcr_sq_fwd lsu_props_fwd u_lsu_props_fwd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cand_i      (cand_i),
    .fwd_ok_i    (fwd_ok_i),
    .line_i      (line_i),
    .mask_i      (mask_i),
    .high_valid_i(high_valid_i),
    .high_line_i (high_line_i),
    .high_mask_i (high_mask_i),
    .poison_i    (poison_i),
    .head_i      (head_i),
    .above_head_i(above_head_i),
    .req_i       (req_i),
    .rsp_o       (rsp_o)
);
