// Proof harness of the store buffer with its properties and free tracked byte.
module lcr_csb_top
  import lcr_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            wr_valid_i,
    input logic                                            wr_barrier_i,
    input logic           [           1:0]                 wr_line_i,
    input logic           [LINE_BYTES-1:0]                 wr_mask_i,
    input csb_word_t                                       wr_word_i,
    input logic                                            wr_poison_i,
    input logic                                            wr_after_i,
    input lcr_fwd_req_t   [  LD_PIPES-1:0]                 fwd_req_i,
    input logic           [  LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_i,
    input logic                                            drain_ready_i,
    input lcr_drain_rsp_t                                  drain_rsp_i,
    input logic                                            retry_i,
    input logic           [           1:0]                 any_line_i
);

  // The buffer only compares lines, so four lines stand for the whole address space: one for each entry, the
  // tracked one and one more.
  logic [LINE_ADDR_W-1:0] line;
  logic [LINE_ADDR_W-1:0] track_line;

  assign line       = LINE_ADDR_W'(wr_line_i);
  assign track_line = LINE_ADDR_W'(any_line_i);

  // Every byte lane of the buffer is the same logic, so each task follows one fixed byte of a free line. The
  // data of the other lanes then drops out of the model.
`ifndef LCR_FORMAL_BYTE
  `define LCR_FORMAL_BYTE 0
`endif
  localparam logic [LINE_OFF_W-1:0] TRACK_BYTE = LINE_OFF_W'(`LCR_FORMAL_BYTE);

  logic                          wr_ready;
  lcr_fwd_rsp_t   [LD_PIPES-1:0] fwd_rsp;
  logic                          drain_valid;
  lcr_drain_req_t                drain;
  logic                          csb_empty;

  lcr_csb u_csb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_ready_o       (wr_ready),
      .wr_barrier_i     (wr_barrier_i),
      .wr_line_i        (line),
      .wr_mask_i        (wr_mask_i),
      .wr_word_i        (wr_word_i),
      .wr_poison_i      (wr_poison_i),
      .wr_after_i       (wr_after_i),
      .fwd_req_i        (fwd_req_i),
      .fwd_rsp_o        (fwd_rsp),
      .fwd_grp_mask_i   (fwd_grp_mask_i),
      .fwd_grp_overlap_o(),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready_i),
      .drain_o          (drain),
      .drain_rsp_i      (drain_rsp_i),
      .retry_i          (retry_i),
      .csb_empty_o      (csb_empty)
  );

  lcr_csb_props u_csb_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready),
      .wr_barrier_i (wr_barrier_i),
      .wr_line_i    (line),
      .wr_mask_i    (wr_mask_i),
      .wr_word_i    (wr_word_i),
      .wr_after_i   (wr_after_i),
      .drain_valid_o(drain_valid),
      .drain_ready_i(drain_ready_i),
      .drain_o      (drain),
      .drain_rsp_i  (drain_rsp_i),
      .retry_i      (retry_i),
      .csb_empty_o  (csb_empty),
      .any_line_i   (track_line),
      .any_byte_i   (TRACK_BYTE)
  );

endmodule
