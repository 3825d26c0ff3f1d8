// Store-load and load-load ordering checks over the load queue.
module lcr_ord
  import lcr_pkg::*;
#(
    localparam int unsigned SRC_W = 3,  // data source bits {CSB, SQ, cache}
    localparam int unsigned SEARCHES = 2  // store-address pipe, vector store groups
) (
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD QUEUE STATE
    input lq_idx_t head_i,
    input rob_idx_t rob_head_i,
    input logic [LQ_DEPTH-1:0] valid_i,
    input logic [LQ_DEPTH-1:0] pa_valid_i,
    input logic [LQ_DEPTH-1:0] done_i,
    input logic [LQ_DEPTH-1:0] faulted_i,
    input logic [LQ_DEPTH-1:0] inflight_i,
    input logic [LQ_DEPTH-1:0] mark_i,
    input logic [LQ_DEPTH-1:0][SRC_W-1:0] src_i,
    input pa_t [LQ_DEPTH-1:0] pa_i,
    input lcr_size_e [LQ_DEPTH-1:0] size_i,
    input rob_idx_t [LQ_DEPTH-1:0] rob_idx_i,
    input sq_idx_t [LQ_DEPTH-1:0] sq_tail_i,
    input sq_idx_t [LQ_DEPTH-1:0] fwd_idx_i,  // SQ entry a completed load forwarded from

    // LOADS IN L2 AND L3
    input logic           [LD_PIPES-1:0] l2_valid_i,
    input lq_idx_t        [LD_PIPES-1:0] l2_lq_idx_i,
    input lcr_ld_result_t [LD_PIPES-1:0] ld_result_i,

    // STORE LINES
    input lcr_ord_search_t [SEARCHES-1:0] search_i,

    // REPORT
    output logic     ordrep_valid_o,
    output rob_idx_t ordrep_rob_idx_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORDS = LINE_BYTES / 8;
  localparam int unsigned POS_W = LQ_IDX_W;
  localparam int unsigned CANDIDATES = LD_PIPES + 1;

  // Oldest set entry, counted from the head: the lowest at or above the head, else the lowest.
  function automatic logic [LQ_IDX_W:0] oldest(logic [LQ_DEPTH-1:0] hits, lq_idx_t head);
    logic found_upper;
    logic found_any;
    lq_idx_t upper;
    lq_idx_t lowest;
    found_upper = 1'b0;
    found_any = 1'b0;
    upper = '0;
    lowest = '0;
    for (int i = LQ_DEPTH - 1; i >= 0; i--) begin
      if (hits[i]) begin
        found_any = 1'b1;
        lowest = lq_idx_t'(i);
        if (lq_idx_t'(i) >= head) begin
          found_upper = 1'b1;
          upper = lq_idx_t'(i);
        end
      end
    end
    return {found_any, found_upper ? upper : lowest};
  endfunction

  // Distance back from a load's SQ tail, 1 for the youngest older store
  function automatic logic [SQ_IDX_W:0] sq_distance(sq_idx_t tail, sq_idx_t idx);
    if (tail > idx) begin
      return (SQ_IDX_W + 1)'(tail - idx);
    end
    return (SQ_IDX_W + 1)'(SQ_DEPTH) - (SQ_IDX_W + 1)'(idx - tail);
  endfunction

  // LOAD BYTES
  // A load that does not cross a line touches its first word and perhaps the next.
  logic [LQ_DEPTH-1:0][15:0] load_bytes;
  rob_idx_t [LQ_DEPTH-1:0] rob_age;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      load_bytes[i] = ((16'd1 << (1 << size_i[i])) - 16'd1) << pa_i[i][2:0];
      rob_age[i] = rob_idx_i[i] - rob_head_i;
    end
  end

  // STORE-LOAD, FIRST CYCLE
  // Compare the store line with every load that may have taken its data. Loads in L2 count as they
  // are, and the others are checked against their completion in the next cycle.
  logic [LQ_DEPTH-1:0] in_l2;
  logic [LQ_DEPTH-1:0] may_have_data;
  logic [LQ_DEPTH-1:0] store_candidate;
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] store_hit;
  rob_idx_t [SEARCHES-1:0] search_age;

  always_comb begin
    in_l2 = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l2_valid_i[p]) begin
        in_l2[l2_lq_idx_i[p]] = 1'b1;
      end
    end
    may_have_data = valid_i & pa_valid_i & ((done_i & ~faulted_i) | inflight_i);
    // A load that faulted on a word an older store now turns out to cover must not trap on it, so faulted
    // loads are checked too. A refetch of a real fault faults again.
    store_candidate = valid_i & pa_valid_i & (done_i | inflight_i);
  end

  always_comb begin
    for (int k = 0; k < SEARCHES; k++) begin
      search_age[k] = search_i[k].rob_idx - rob_head_i;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        logic [WORDS-1:0][7:0] store_words;
        logic [2:0] word;
        logic [7:0] next_word;
        logic overlap;
        store_words = search_i[k].mask;
        word = pa_i[i][LINE_OFF_W-1:3];
        next_word = (word == 3'(WORDS - 1)) ? 8'h00 : store_words[word+3'd1];
        overlap = |(store_words[word] & load_bytes[i][7:0]) | |(next_word & load_bytes[i][15:8]);
        store_hit[k][i] = store_candidate[i] && overlap &&
            pa_i[i][PA_W-1:LINE_OFF_W] == search_i[k].line &&
            rob_age[i] > search_age[k];
      end
    end
  end

  // S2/S3 REGISTER
  logic [SEARCHES-1:0] search_valid_q;
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] store_hit_q;
  sq_idx_t [SEARCHES-1:0] store_idx_q;
  logic [LQ_DEPTH-1:0] in_l2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= '0;
    end else begin
      for (int k = 0; k < SEARCHES; k++) begin
        search_valid_q[k] <= search_i[k].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    store_hit_q <= store_hit;
    in_l2_q     <= in_l2;
    for (int k = 0; k < SEARCHES; k++) begin
      store_idx_q[k] <= search_i[k].sq_idx;
    end
  end

  // STORE-LOAD, SECOND CYCLE
  // A load that forwarded everything from the SQ is stale only when its store is older than the
  // checked one. Loads from the L2 stage are in L3 now and are taken whatever their outcome.
  logic [LQ_DEPTH-1:0] store_violator;

  always_comb begin
    store_violator = '0;
    for (int k = 0; k < SEARCHES; k++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        logic older_source;
        older_source = src_i[i][0] || src_i[i][2] ||
            (src_i[i][1] &&
             sq_distance(sq_tail_i[i], fwd_idx_i[i]) > sq_distance(sq_tail_i[i], store_idx_q[k]));
        if (search_valid_q[k] && store_hit_q[k][i] && valid_i[i] &&
            (in_l2_q[i] || (done_i[i] && (faulted_i[i] || older_source)))) begin
          store_violator[i] = 1'b1;
        end
      end
    end
  end

  // LOAD-LOAD
  // The low half of a split load counts as a completion of its own line.
  // A load completing in L3 finds the younger marked loads of its line that have taken data. The
  // search runs on registered state, and only the completion gates its result.
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] load_violator;
  logic [LD_PIPES-1:0] older_translated;  // a load with a poisoned base completes with no address

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      lq_idx_t older_idx;
      rob_idx_t older_age;
      logic [LINE_ADDR_W-1:0] older_line;
      older_idx = ld_result_i[p].lq_idx;
      older_age = '0;
      older_line = '0;
      older_translated[p] = 1'b0;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (older_idx == lq_idx_t'(i)) begin
          older_age = rob_age[i];
          older_line = pa_i[i][PA_W-1:LINE_OFF_W];
          older_translated[p] = pa_valid_i[i];
        end
      end
      for (int i = 0; i < LQ_DEPTH; i++) begin
        load_violator[p][i] = mark_i[i] && may_have_data[i] &&
            pa_i[i][PA_W-1:LINE_OFF_W] == older_line && rob_age[i] > older_age;
      end
    end
  end

  // OLDEST VIOLATOR
  logic [CANDIDATES-1:0] candidate_valid;
  lq_idx_t [CANDIDATES-1:0] candidate_idx;
  logic [CANDIDATES-1:0][POS_W-1:0] candidate_pos;

  always_comb begin
    {candidate_valid[0], candidate_idx[0]} = oldest(store_violator, head_i);
    for (int p = 0; p < LD_PIPES; p++) begin
      logic found;
      {found, candidate_idx[p+1]} = oldest(load_violator[p], head_i);
      candidate_valid[p+1] = found && older_translated[p] && ld_result_i[p].valid &&
          (ld_result_i[p].outcome == LD_DONE ||
           (ld_result_i[p].outcome == LD_REPLAY && ld_result_i[p].reason == RP_SPLIT));
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      candidate_pos[c] = (candidate_idx[c] >= head_i) ? POS_W'(candidate_idx[c] - head_i) :
          POS_W'(LQ_DEPTH) - POS_W'(head_i - candidate_idx[c]);
    end
  end

  lq_idx_t report_idx;

  always_comb begin
    logic [POS_W-1:0] best_pos;
    ordrep_valid_o = 1'b0;
    report_idx = '0;
    best_pos = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_valid[c] && (!ordrep_valid_o || candidate_pos[c] < best_pos)) begin
        ordrep_valid_o = 1'b1;
        report_idx = candidate_idx[c];
        best_pos = candidate_pos[c];
      end
    end
    ordrep_rob_idx_o = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (report_idx == lq_idx_t'(i)) begin
        ordrep_rob_idx_o = rob_idx_i[i];
      end
    end
  end

  // ASSERTIONS
  `LCR_ASSERT(report_is_live, !ordrep_valid_o || valid_i[report_idx])
  `LCR_ASSERT(head_in_range, head_i < LQ_IDX_W'(LQ_DEPTH))
  `LCR_COVER(store_load_violation, candidate_valid[0])
  `LCR_COVER(load_load_violation, |candidate_valid[CANDIDATES-1:1])
  `LCR_COVER(two_searches, &search_valid_q)
  `LCR_COVER(violations_meet, candidate_valid[0] && |candidate_valid[CANDIDATES-1:1])
  `LCR_COVER(violator_from_l2, |(store_violator & in_l2_q))
  `LCR_COVER(faulted_violator, |(store_violator & faulted_i))
  `LCR_COVER(forward_from_younger_store,
             |(store_hit_q[0] & done_i & ~store_violator & ~in_l2_q) && search_valid_q[0])
  `LCR_ASSERT_KNOWN(report_known, ordrep_valid_o)

endmodule
