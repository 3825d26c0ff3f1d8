// Committed store buffer of line entries that coalesce and drain to the cache.
module lcr_csb
  import lcr_pkg::*;
(
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // WRITE FROM THE STORE QUEUE OR THE VECTOR SEQUENCER
    input  logic                        wr_valid_i,
    output logic                        wr_ready_o,
    input  logic                        wr_barrier_i,
    input  logic      [LINE_ADDR_W-1:0] wr_line_i,
    input  logic      [ LINE_BYTES-1:0] wr_mask_i,
    input  csb_word_t                   wr_word_i,     // byte k feeds every line byte k mod 32
    input  logic                        wr_poison_i,
    input  logic                        wr_after_i,    // drains after the entry written last

    // FORWARDING SEARCH (L2)
    input lcr_fwd_req_t [LD_PIPES-1:0] fwd_req_i,
    output lcr_fwd_rsp_t [LD_PIPES-1:0] fwd_rsp_o,  // L3, registered
    input logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_i,  // vector window bytes
    output logic [LD_PIPES-1:0] fwd_grp_overlap_o,  // L3, registered

    // DRAIN
    output logic           drain_valid_o,
    input  logic           drain_ready_i,
    output lcr_drain_req_t drain_o,
    input  lcr_drain_rsp_t drain_rsp_i,
    input  logic           retry_i,

    output logic csb_empty_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_BYTES = XLEN / 8;

  typedef logic [CSB_DEPTH-1:0] entry_vec_t;

  function automatic entry_vec_t lowest(entry_vec_t bits);
    entry_vec_t below;
    below = bits;
    for (int step = 1; step < CSB_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic csb_idx_t encode(entry_vec_t onehot);
    csb_idx_t idx;
    idx = '0;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      idx = idx | ({CSB_IDX_W{onehot[e]}} & CSB_IDX_W'(e));
    end
    return idx;
  endfunction

  // ENTRY STATE
  entry_vec_t valid_q, valid_d;
  entry_vec_t started_q, started_d;  // offered to the cache once, closed to coalescing
  entry_vec_t inflight_q, inflight_d;  // accepted, waiting for the response
  entry_vec_t parked_q, parked_d;  // needs the line in M, waits for a retry
  entry_vec_t fenced_q, fenced_d;  // a barrier is younger than the entry
  entry_vec_t line_tail_q, line_tail_d;  // youngest entry of its line
  logic [CSB_DEPTH-1:0][CSB_DEPTH-1:0] wait_q, wait_d;  // [a][b]: a may not drain before b is freed
  logic [CSB_DEPTH-1:0][CSB_DEPTH-1:0] older_q, older_d;  // [a][b]: a is older than b

  logic [CSB_DEPTH-1:0][LINE_ADDR_W-1:0] line_q;
  logic [CSB_DEPTH-1:0][LINE_BYTES-1:0] mask_q;
  logic [CSB_DEPTH-1:0][LINE_BYTES*8-1:0] data_q;
  logic [CSB_DEPTH-1:0][LINE_BYTES-1:0] poison_q;  // per byte, so clean bytes beside poisoned ones stay clean

  logic open_valid_q;  // entry written last, kept back from the drain while stores keep arriving
  csb_idx_t open_idx_q;
  logic offer_valid_q, offer_valid_d;
  csb_idx_t offer_idx_q, offer_idx_d;

  // DRAIN RESPONSE
  entry_vec_t freed;
  entry_vec_t need_m;

  always_comb begin
    freed  = '0;
    need_m = '0;
    if (drain_rsp_i.valid) begin
      freed[drain_rsp_i.csb_idx]  = drain_rsp_i.status == DRAIN_DONE;
      need_m[drain_rsp_i.csb_idx] = drain_rsp_i.status == DRAIN_NEED_M;
    end
  end

  // WRITE DECODE
  // A store coalesces only into the youngest entry of its line.
  logic store_wr;
  logic barrier_wr;
  logic merge;
  entry_vec_t same_line;
  entry_vec_t merge_hit;
  entry_vec_t alloc;
  entry_vec_t write_en;
  logic full;

  // The ready comes from the valid flops alone, so a barrier waits while the CSB is full as a store does.
  assign full       = &valid_q;
  assign wr_ready_o = !full;
  assign store_wr   = wr_valid_i && !wr_barrier_i && !full;
  assign barrier_wr = wr_valid_i && wr_barrier_i && !full;

  always_comb begin
    for (int e = 0; e < CSB_DEPTH; e++) begin
      same_line[e] = valid_q[e] && line_q[e] == wr_line_i;
      merge_hit[e] = same_line[e] && line_tail_q[e] && !fenced_q[e] && !started_q[e] && !wr_after_i;
    end
    merge    = |merge_hit;
    alloc    = (store_wr && !merge) ? lowest(~valid_q) : '0;
    write_en = store_wr ? (merge_hit | alloc) : '0;
  end

  // DRAIN PICK
  // The offer is registered and held until accepted, and the entry picked is closed to coalescing from the
  // next edge, so its data is stable while offered. The entry written last stays open while the store queue
  // keeps writing, which gives a run of stores to one line the chance to coalesce. A full CSB writes nothing,
  // so it never holds an entry back.
  entry_vec_t offered;
  entry_vec_t held;
  entry_vec_t eligible;
  entry_vec_t pick;
  logic accept;
  logic load_offer;

  always_comb begin
    offered = '0;
    offered[offer_idx_q] = offer_valid_q;
    held = '0;
    held[open_idx_q] = open_valid_q && store_wr;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      eligible[e] = valid_q[e] && !inflight_q[e] && !offered[e] && !held[e] && !parked_q[e] && ~|wait_q[e];
    end
    for (int e = 0; e < CSB_DEPTH; e++) begin
      logic older_eligible;
      older_eligible = 1'b0;
      for (int f = 0; f < CSB_DEPTH; f++) begin
        older_eligible = older_eligible | (eligible[f] & older_q[f][e]);
      end
      pick[e] = eligible[e] && !older_eligible;
    end
  end

  assign accept     = offer_valid_q && drain_ready_i;
  assign load_offer = !offer_valid_q || drain_ready_i;

  always_comb begin
    offer_valid_d = offer_valid_q;
    offer_idx_d   = offer_idx_q;
    if (load_offer) begin
      offer_valid_d = |pick;
      offer_idx_d   = encode(pick);
    end
  end

  // ENTRY CONTROL
  // The high half of a split store takes an entry of its own that waits for the entry of its low half.
  entry_vec_t last_written;

  always_comb begin
    last_written = '0;
    last_written[open_idx_q] = open_valid_q;
  end

  always_comb begin
    valid_d     = (valid_q & ~freed) | alloc;
    started_d   = (started_q | (load_offer ? pick : '0)) & ~alloc;
    inflight_d  = (inflight_q | (accept ? offered : '0)) & ~freed & ~need_m;
    parked_d    = retry_i ? '0 : (parked_q | need_m);
    fenced_d    = barrier_wr ? (fenced_q | valid_q) : (fenced_q & ~alloc);
    line_tail_d = |alloc ? ((line_tail_q & ~same_line) | alloc) : line_tail_q;
    older_d     = older_q;
    wait_d      = wait_q;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      for (int f = 0; f < CSB_DEPTH; f++) begin
        if (freed[f]) begin
          wait_d[e][f] = 1'b0;
        end
      end
      if (alloc[e]) begin
        wait_d[e] = valid_q & ~freed & (fenced_q | same_line | (wr_after_i ? last_written : '0));
        for (int f = 0; f < CSB_DEPTH; f++) begin
          older_d[e][f] = 1'b0;
          older_d[f][e] = f != e;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      started_q     <= '0;
      inflight_q    <= '0;
      parked_q      <= '0;
      fenced_q      <= '0;
      line_tail_q   <= '0;
      wait_q        <= '0;
      older_q       <= '0;
      offer_valid_q <= 1'b0;
      offer_idx_q   <= '0;
      open_valid_q  <= 1'b0;
      open_idx_q    <= '0;
    end else begin
      valid_q       <= valid_d;
      started_q     <= started_d;
      inflight_q    <= inflight_d;
      parked_q      <= parked_d;
      fenced_q      <= fenced_d;
      line_tail_q   <= line_tail_d;
      wait_q        <= wait_d;
      older_q       <= older_d;
      offer_valid_q <= offer_valid_d;
      offer_idx_q   <= offer_idx_d;
      // store_wr and barrier_wr are exclusive, so a single enable avoids an x default
      if (store_wr || barrier_wr) begin
        open_valid_q <= store_wr;
      end
      if (store_wr) begin
        open_idx_q <= encode(write_en);
      end
    end
  end

  // ENTRY DATA
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < CSB_DEPTH; e++) begin
      if (alloc[e]) begin
        line_q[e]   <= wr_line_i;
        mask_q[e]   <= wr_mask_i;
        poison_q[e] <= wr_poison_i ? wr_mask_i : '0;
      end else if (write_en[e]) begin
        mask_q[e]   <= mask_q[e] | wr_mask_i;
        poison_q[e] <= (poison_q[e] & ~wr_mask_i) | (wr_poison_i ? wr_mask_i : '0);
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (write_en[e] && wr_mask_i[b]) begin
          data_q[e][8*b+:8] <= wr_word_i[8*(b%CSB_WR_BYTES)+:8];
        end
      end
    end
  end

  // DRAIN REQUEST
  always_comb begin
    drain_o.csb_idx = offer_idx_q;
    drain_o.line    = line_q[offer_idx_q];
    drain_o.mask    = mask_q[offer_idx_q];
    drain_o.data    = data_q[offer_idx_q];
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      drain_o.poison[w] = |poison_q[offer_idx_q][w*WORD_BYTES+:WORD_BYTES];
    end
  end

  assign drain_valid_o = offer_valid_q;
  assign csb_empty_o   = ~|valid_q;

  // FORWARDING SEARCH
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_search
    lcr_csb_search u_search (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q),
        .line_i  (line_q),
        .mask_i  (mask_q),
        .data_i  (data_q),
        .poison_i(poison_q),
        .older_i (older_q),
        .req_i   (fwd_req_i[p]),
        .rsp_o   (fwd_rsp_o[p]),
        .grp_mask_i(fwd_grp_mask_i[p]),
        .grp_overlap_o(fwd_grp_overlap_o[p])
    );
  end

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(CsbDrain, drain_valid_o, drain_ready_i, drain_o)
  `LCR_ASSERT_HANDSHAKE(CsbWr, wr_valid_i, wr_ready_o, {wr_barrier_i, wr_line_i, wr_mask_i,
                                                        wr_word_i, wr_poison_i})
  `LCR_ASSERT_ONEHOT0(CsbMergeOneHot, merge_hit)
  `LCR_ASSERT(CsbOfferLive, offer_valid_q |-> valid_q[offer_idx_q] && started_q[offer_idx_q])
  `LCR_ASSERT(CsbRspInflight, drain_rsp_i.valid |-> inflight_q[drain_rsp_i.csb_idx])
  `LCR_ASSERT(CsbNoStoreMask, store_wr |-> wr_mask_i != '0)
  `LCR_ASSERT_KNOWN(CsbKnownCtrl, {drain_valid_o, wr_ready_o, csb_empty_o})

  for (genvar e = 0; e < CSB_DEPTH; e++) begin : g_check
    `LCR_ASSERT(CsbWaitOnLive, valid_q[e] |-> (wait_q[e] & ~valid_q) == '0)
  end

  `LCR_COVER(CsbMerge, store_wr && merge)
  `LCR_COVER(CsbBarrierSplitsLine, store_wr && |(same_line & line_tail_q & fenced_q))
  `LCR_COVER(CsbPassParked, accept && |parked_q)
  `LCR_COVER(CsbRetry, retry_i && |parked_q)
  `LCR_COVER(CsbFullStall, wr_valid_i && !wr_barrier_i && full)
  `LCR_COVER(CsbBarrierWaits, wr_valid_i && wr_barrier_i && full)
  `LCR_COVER(CsbTwoInflight, $countones(inflight_q) >= 2)

endmodule
