// Store-order and drain properties of the committed store buffer, bound into the testbench.
module lsu_props_csb
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        wr_valid_i,
    input logic                        wr_ready_o,
    input logic                        wr_barrier_i,
    input logic      [LINE_ADDR_W-1:0] wr_line_i,
    input logic      [ LINE_BYTES-1:0] wr_mask_i,
    input csb_word_t                   wr_word_i,
    input logic                        wr_after_i,

    input logic           drain_valid_o,
    input logic           drain_ready_i,
    input lcr_drain_req_t drain_o,
    input lcr_drain_rsp_t drain_rsp_i,
    input logic           retry_i,

    input logic csb_empty_o
);

  // SHARED CHECKER
  lcr_csb_props u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready_o),
      .wr_barrier_i (wr_barrier_i),
      .wr_line_i    (wr_line_i),
      .wr_mask_i    (wr_mask_i),
      .wr_word_i    (wr_word_i),
      .wr_after_i   (wr_after_i),
      .drain_valid_o(drain_valid_o),
      .drain_ready_i(drain_ready_i),
      .drain_o      (drain_o),
      .drain_rsp_i  (drain_rsp_i),
      .retry_i      (retry_i),
      .csb_empty_o  (csb_empty_o),
      .any_line_i   ('0),
      .any_byte_i   ('0)
  );

  localparam int unsigned DRAIN_BOUND = lcr_props_pkg::CSB_DRAIN_BOUND;

  logic accept;

  assign accept = drain_valid_o && drain_ready_i;

  // STORE ORDER
  p_drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !u_props.tracking)
      u_props.done_tracked |-> u_props.done_version > u_props.last_done_q &&
                               u_props.done_version <= u_props.written_q);

  p_drain_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !u_props.tracking)
      csb_empty_o |-> u_props.last_done_q == u_props.written_q);

  // An entry is accepted again only after its answer.
  p_answer_before_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> !u_props.inflight_q[drain_o.csb_idx] ||
      (drain_rsp_i.valid && drain_rsp_i.csb_idx == drain_o.csb_idx));

  // PROGRESS
  p_drain_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !csb_empty_o && !wr_valid_i && !u_props.cache_late_q |->
      ##[0:DRAIN_BOUND-1] csb_empty_o || wr_valid_i || u_props.cache_late_q);

  // REPORT
  // Drains that ended while the cache kept its bounds, so the progress check applied
  logic        empty_q;
  int unsigned drains_checked_q;
  int unsigned ready_max_q;
  int unsigned answer_max_q;
  int unsigned retry_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q          <= 1'b1;
      drains_checked_q <= 0;
      ready_max_q      <= 0;
      answer_max_q     <= 0;
      retry_max_q      <= 0;
    end else begin
      if (u_props.ready_wait_q > ready_max_q) ready_max_q <= u_props.ready_wait_q;
      if (u_props.retry_wait_q > retry_max_q) retry_max_q <= u_props.retry_wait_q;
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if (u_props.answer_wait_q[e] > answer_max_q) answer_max_q <= u_props.answer_wait_q[e];
      end
      empty_q <= csb_empty_o;
      if (csb_empty_o && !empty_q && !u_props.cache_late_q)
        drains_checked_q <= drains_checked_q + 1;
    end
  end

  final
    $display(
        "[%m] %0d drains to empty within the cache bounds, longest waits: ready %0d, answer %0d, retry %0d",
        drains_checked_q,
        ready_max_q,
        answer_max_q,
        retry_max_q
    );

endmodule

bind lcr_csb lsu_props_csb u_lsu_props_csb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_ready_o   (wr_ready_o),
    .wr_barrier_i (wr_barrier_i),
    .wr_line_i    (wr_line_i),
    .wr_mask_i    (wr_mask_i),
    .wr_word_i    (wr_word_i),
    .wr_after_i   (wr_after_i),
    .drain_valid_o(drain_valid_o),
    .drain_ready_i(drain_ready_i),
    .drain_o      (drain_o),
    .drain_rsp_i  (drain_rsp_i),
    .retry_i      (retry_i),
    .csb_empty_o  (csb_empty_o)
);
