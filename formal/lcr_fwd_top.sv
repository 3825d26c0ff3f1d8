// Proof harness of the store queue forwarding search with its properties.
module lcr_fwd_top
  import lcr_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic      [  SQ_DEPTH-1:0]                 cand_i,
    input logic      [  SQ_DEPTH-1:0]                 fwd_ok_i,
    input logic      [  SQ_DEPTH-1:0][           1:0] line_i,
    input logic      [  SQ_DEPTH-1:0][LINE_BYTES-1:0] mask_i,
    input logic      [  SQ_DEPTH-1:0]                 high_valid_i,
    input logic      [  SQ_DEPTH-1:0][           1:0] high_line_i,
    input logic      [  SQ_DEPTH-1:0][    XLEN/8-1:0] high_mask_i,
    input logic      [  SQ_DEPTH-1:0][           2:0] offset_i,
    input logic      [  SQ_DEPTH-1:0]                 poison_i,
    input sq_idx_t                                    head_i,
    input logic      [  SQ_DEPTH-1:0]                 above_head_i,
    input logic                                       req_valid_i,
    input logic      [           1:0]                 req_line_i,
    input logic      [LINE_OFF_W-1:0]                 req_offset_i,
    input lcr_size_e                                  req_size_i,
    input sq_idx_t                                    req_sq_tail_i,
    input logic      [LINE_BYTES-1:0]                 req_line_mask_i
);

  // Four lines stand for the address space, because the search only compares lines. Data does not take
  // part in the answer, so it is left at zero.
  logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line;
  logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line;
  lcr_fwd_req_t                                 req;
  lcr_fwd_rsp_t                                 rsp;

  for (genvar e = 0; e < SQ_DEPTH; e++) begin : g_entry
    assign line[e]      = LINE_ADDR_W'(line_i[e]);
    assign high_line[e] = LINE_ADDR_W'(high_line_i[e]);
  end

  always_comb begin
    req           = '0;
    req.valid     = req_valid_i;
    req.paddr     = {LINE_ADDR_W'(req_line_i), req_offset_i};
    req.size      = req_size_i;
    req.sq_tail   = req_sq_tail_i;
    req.line_mask = req_line_mask_i;
  end

  lcr_sq_fwd u_fwd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand_i),
      .fwd_ok_i     (fwd_ok_i),
      .line_i       (line),
      .mask_i       (mask_i),
      .high_valid_i (high_valid_i),
      .high_line_i  (high_line),
      .high_mask_i  (high_mask_i),
      .offset_i     (offset_i),
      .data_i       ('0),
      .poison_i     (poison_i),
      .head_i       (head_i),
      .above_head_i (above_head_i),
      .req_i        (req),
      .rsp_o        (rsp),
      .data_o       (),
      .grp_mask_i   ('0),
      .grp_overlap_o()
  );

  lcr_fwd_props u_fwd_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (cand_i),
      .fwd_ok_i    (fwd_ok_i),
      .line_i      (line),
      .mask_i      (mask_i),
      .high_valid_i(high_valid_i),
      .high_line_i (high_line),
      .high_mask_i (high_mask_i),
      .poison_i    (poison_i),
      .head_i      (head_i),
      .above_head_i(above_head_i),
      .req_i       (req),
      .rsp_o       (rsp)
  );

endmodule
