// Store queue forwarding search for one load pipe.
module lcr_sq_fwd
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ENTRY STATE
    input logic [SQ_DEPTH-1:0] cand_i,  // address known, no fault, writes memory
    input logic [SQ_DEPTH-1:0] fwd_ok_i,  // plain store with data present
    input logic [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line_i,
    input logic [SQ_DEPTH-1:0][LINE_BYTES-1:0] mask_i,  // bytes written, at line offsets
    input logic [SQ_DEPTH-1:0] high_valid_i,  // split store with its high half written
    input logic [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line_i,
    input logic [SQ_DEPTH-1:0][XLEN/8-1:0] high_mask_i,  // high half bytes, line offsets 0 to 7
    input logic [SQ_DEPTH-1:0][2:0] offset_i,  // PA[2:0] of the store
    input xword_t [SQ_DEPTH-1:0] data_i,  // store-relative bytes
    input logic [SQ_DEPTH-1:0] poison_i,
    input sq_idx_t head_i,
    input logic [SQ_DEPTH-1:0] above_head_i,  // entries at or above the head, registered

    // SEARCH
    // The request names its LQ entry for the pipe's use only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcr_fwd_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lcr_fwd_rsp_t rsp_o,  // registered, answer to the search of the cycle before (L3)
    output xword_t       data_o, // forwarded bytes of the search of the cycle before (L3)

    // VECTOR WINDOW, same line and age window as the request
    input  logic [LINE_BYTES-1:0] grp_mask_i,
    output logic                  grp_overlap_o  // registered, as rsp_o
);

  `include "lcr_assert.svh"

  localparam int unsigned LOAD_BYTES = XLEN / 8;

  // Youngest (highest index) set bit, as a one-hot vector
  function automatic logic [SQ_DEPTH-1:0] highest(logic [SQ_DEPTH-1:0] bits);
    logic [SQ_DEPTH-1:0] above;
    above = bits;
    for (int step = 1; step < SQ_DEPTH; step = step * 2) begin
      above = above | (above >> step);
    end
    return bits & ~(above >> 1);
  endfunction

  // LOAD BYTES
  logic [ LOAD_BYTES-1:0] size_mask;
  logic [ LINE_BYTES-1:0] load_mask;
  logic [LINE_ADDR_W-1:0] load_line;
  logic [            2:0] load_offset;

  always_comb begin
    case (req_i.size)
      SIZE_B:  size_mask = 8'h01;
      SIZE_H:  size_mask = 8'h03;
      SIZE_W:  size_mask = 8'h0f;
      default: size_mask = 8'hff;
    endcase
  end

  // The line mask comes registered with the request, so the compares start without a shifter.
  assign load_line   = req_i.paddr[PA_W-1:LINE_OFF_W];
  assign load_offset = req_i.paddr[2:0];
  assign load_mask   = req_i.line_mask;

  // OVERLAP AND AGE WINDOW
  // The window runs from the head up to the load's recorded tail, so head equal to tail is empty.
  logic [SQ_DEPTH-1:0] overlap;
  logic [SQ_DEPTH-1:0] covered;
  logic [SQ_DEPTH-1:0] below_tail;
  logic [SQ_DEPTH-1:0] from_head;
  logic [SQ_DEPTH-1:0] in_window;
  logic [SQ_DEPTH-1:0] older;
  logic [SQ_DEPTH-1:0] grp_hit;
  logic                wrapped;

  assign wrapped = req_i.sq_tail < head_i;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      logic low_hit;
      logic high_hit;
      low_hit = line_i[e] == load_line && |(mask_i[e] & load_mask);
      high_hit      = high_valid_i[e] && high_line_i[e] == load_line &&
          |(LINE_BYTES'(high_mask_i[e]) & load_mask);
      overlap[e] = cand_i[e] && (low_hit || high_hit);
      grp_hit[e] = cand_i[e] && ((line_i[e] == load_line && |(mask_i[e] & grp_mask_i)) ||
          (high_valid_i[e] && high_line_i[e] == load_line &&
           |(LINE_BYTES'(high_mask_i[e]) & grp_mask_i)));
      covered[e]    = low_hit ? ~|(load_mask & ~mask_i[e]) :
          ~|(load_mask & ~LINE_BYTES'(high_mask_i[e]));
      below_tail[e] = SQ_IDX_W'(e) < req_i.sq_tail;
      from_head[e] = above_head_i[e];
      in_window[e] = wrapped ? (below_tail[e] || from_head[e]) : (below_tail[e] && from_head[e]);
    end
    older = overlap & in_window;
  end

  logic grp_overlap;

  assign grp_overlap = req_i.valid && |(grp_hit & in_window);

  // YOUNGEST OLDER STORE
  // Stores below the tail are younger than those above it when the window wraps.
  logic [SQ_DEPTH-1:0] low_part;
  logic [SQ_DEPTH-1:0] high_part;
  logic [SQ_DEPTH-1:0] pick;

  assign low_part  = older & below_tail;
  assign high_part = older & ~below_tail;
  assign pick      = |low_part ? highest(low_part) : highest(high_part);

  // SELECTED STORE
  // Under full cover the load starts at most seven bytes into the store, so three bits of offset
  // suffice. Each entry's byte shift is found beside the search. Only an entry that can forward is
  // picked for data.
  logic    [SQ_DEPTH-1:0] pick_data_ok;
  logic                   pick_fwd_ok;
  logic                   pick_poison;
  logic    [         2:0] shift;
  sq_idx_t                pick_idx;

  assign pick_data_ok = pick & fwd_ok_i & covered & {SQ_DEPTH{req_i.valid}};

  always_comb begin
    pick_fwd_ok = 1'b0;
    pick_poison = 1'b0;
    shift       = '0;
    pick_idx    = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      pick_fwd_ok = pick_fwd_ok | pick_data_ok[e];
      pick_poison = pick_poison | (pick[e] & poison_i[e]);
      shift       = shift | ({3{pick_data_ok[e]}} & (load_offset - offset_i[e]));
      pick_idx    = pick_idx | ({SQ_IDX_W{pick[e]}} & SQ_IDX_W'(e));
    end
  end

  // RESPONSE
  lcr_fwd_rsp_t rsp;

  always_comb begin
    rsp = '0;
    if (req_i.valid && |older) begin
      rsp.wait_idx = pick_idx;
      if (pick_fwd_ok) begin
        rsp.mask   = size_mask;
        rsp.poison = pick_poison;
      end else begin
        rsp.replay = 1'b1;
      end
    end
  end

  // ANSWER AND DATA IN L3
  // The answer, the one-hot pick and the shift are registered, and the 48-input data mux and the shift run in
  // L3 beside the cache read. The reader takes the answer straight from these flops. A store's data is written
  // once before it can forward, and the next store in the entry sends its data two or more cycles after its
  // dispatch, so the entry holds the same bytes in L3.
  logic [SQ_DEPTH-1:0] pick_data_q;
  logic [2:0] shift_q;
  lcr_fwd_rsp_t rsp_q;
  logic grp_overlap_q;
  xword_t l3_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_data_q   <= '0;
      shift_q       <= '0;
      rsp_q         <= '0;
      grp_overlap_q <= 1'b0;
    end else begin
      pick_data_q   <= pick_data_ok;
      shift_q       <= shift;
      rsp_q         <= rsp;
      grp_overlap_q <= grp_overlap;
    end
  end

  assign rsp_o         = rsp_q;
  assign grp_overlap_o = grp_overlap_q;

  always_comb begin
    l3_data = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      l3_data = l3_data | ({XLEN{pick_data_q[e]}} & data_i[e]);
    end
  end

  assign data_o = l3_data >> {shift_q, 3'b000};

  // ASSERTIONS
  `LCR_ASSERT_ONEHOT0(SqFwdPickOneHot, pick)
  `LCR_ASSERT(SqFwdPickWhenOlder, req_i.valid |-> |older == |pick)
  `LCR_ASSERT(SqFwdReplayOrData, !(rsp.replay && |rsp.mask))
  for (genvar e = 0; e < SQ_DEPTH; e++) begin : g_assert_head
    `LCR_ASSERT(SqFwdAboveHead, above_head_i[e] == (SQ_IDX_W'(e) >= head_i))
  end
`ifndef LCR_SYNTHESIS
  // The bytes that the entry held in L2, against those read in L3
  xword_t expected_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_data_q <= '0;
    end else begin
      expected_data_q <= |pick_data_ok ? data_i[pick_idx] >> {shift, 3'b000} : '0;
    end
  end

  `LCR_ASSERT(SqFwdDataInL3, data_o == expected_data_q)
`endif
  `LCR_ASSERT(SqFwdLineMask, req_i.valid |-> req_i.line_mask == access_line_mask(
                             req_i.paddr[LINE_OFF_W-1:0], req_i.size))

endmodule
