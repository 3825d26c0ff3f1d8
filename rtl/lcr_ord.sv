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
    input logic [LQ_DEPTH-1:0] from_head_i,  // entries at or above the head, from flops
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
    input logic           [LD_PIPES-1:0]            l2_valid_i,
    input lq_idx_t        [LD_PIPES-1:0]            l2_lq_idx_i,
    input lcr_ld_result_t [LD_PIPES-1:0]            ld_result_i,
    input logic           [LD_PIPES-1:0][SRC_W-1:0] ld_result_src_i,
    input sq_idx_t        [LD_PIPES-1:0]            ld_result_fwd_idx_i,

    // VECTOR LOAD ACCESSES, in place of the pipe's own load
    input logic    [LD_PIPES-1:0]                  vec_l2_valid_i,
    input lq_idx_t [LD_PIPES-1:0]                  vec_l2_lq_idx_i,  // entry of the vector load
    input logic    [LD_PIPES-1:0]                  vec_l3_read_i,    // from flops
    input logic    [LD_PIPES-1:0][LINE_ADDR_W-1:0] vec_l3_line_i,

    // STORE LINES
    input lcr_ord_search_t [SEARCHES-1:0] search_i,

    // LR READ, from flops
    input logic                   lr_check_valid_i,
    input logic [LINE_ADDR_W-1:0] lr_check_line_i,

    // REPORT
    output logic     ordrep_valid_o,
    output rob_idx_t ordrep_rob_idx_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORDS = LINE_BYTES / 8;
  localparam int unsigned KEY_W = LQ_IDX_W + 1;  // {below the head, index}, lower is older
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = LQ_DEPTH / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_W);
  localparam int unsigned LR_CAND = LD_PIPES + 1;
  localparam int unsigned CANDIDATES = LD_PIPES + 2;  // store-load, load-load per pipe, LR

  // Lowest set bit as {found, index}. Each group of eight and then the group are picked one-hot, with
  // every choice made from an OR of the bits below it, so no step waits for the previous one.
  function automatic logic [LQ_IDX_W:0] first_set(logic [LQ_DEPTH-1:0] bits);
    logic [GROUPS-1:0] group_any;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] group_first;
    logic [LQ_IDX_W-1:0] idx;
    logic below;
    idx = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |bits[g*GROUP_W+:GROUP_W];
      group_first[g] = '0;
      below = 1'b0;
      for (int b = 0; b < GROUP_W; b++) begin
        if (bits[g*GROUP_W+b] && !below) begin
          group_first[g] = group_first[g] | GROUP_IDX_W'(b);
        end
        below = below | bits[g*GROUP_W+b];
      end
    end
    below = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any[g] && !below) begin
        idx = idx | (LQ_IDX_W'(g * GROUP_W) | LQ_IDX_W'(group_first[g]));
      end
      below = below | group_any[g];
    end
    return {|group_any, idx};
  endfunction

  // Oldest set entry, counted from the head: the lowest at or above the head, else the lowest. The
  // result is {found, at or above the head, index}.
  function automatic logic [LQ_IDX_W+1:0] oldest(logic [LQ_DEPTH-1:0] hits,
                                                 logic [LQ_DEPTH-1:0] upper_half);
    logic found_upper;
    logic found_any;
    lq_idx_t upper;
    lq_idx_t lowest;
    {found_upper, upper} = first_set(hits & upper_half);
    {found_any, lowest}  = first_set(hits);
    return {found_any, found_upper, found_upper ? upper : lowest};
  endfunction

  // Oldest set entry as a one-hot vector, found beside its index so that the ROB index read needs no
  // decode of the index.
  function automatic logic [LQ_DEPTH-1:0] lowest_onehot(logic [LQ_DEPTH-1:0] bits);
    logic [LQ_DEPTH-1:0] result;
    logic below_group;
    logic below;
    below_group = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      below = 1'b0;
      for (int b = 0; b < GROUP_W; b++) begin
        result[g*GROUP_W+b] = bits[g*GROUP_W+b] && !below && !below_group;
        below = below | bits[g*GROUP_W+b];
      end
      below_group = below_group | below;
    end
    return result;
  endfunction

  function automatic logic [LQ_DEPTH-1:0] oldest_onehot(logic [LQ_DEPTH-1:0] hits,
                                                        logic [LQ_DEPTH-1:0] upper_half);
    return |(hits & upper_half) ? lowest_onehot(hits & upper_half) : lowest_onehot(hits);
  endfunction

  // Store a lies further back from a load's SQ tail than store b. An index at or above the tail has
  // wrapped and lies further back than any below it, so no distance is subtracted.
  function automatic logic sq_further_back(sq_idx_t tail, sq_idx_t a, sq_idx_t b);
    logic a_wrapped;
    logic b_wrapped;
    a_wrapped = a >= tail;
    b_wrapped = b >= tail;
    return a_wrapped == b_wrapped ? a < b : a_wrapped;
  endfunction

  // ENTRIES AT OR ABOVE THE HEAD
  // The queue registers them from its next head, so the oldest-first selects start from flops.
  logic [LQ_DEPTH-1:0] from_head;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      from_head[i] = from_head_i[i];
    end
  end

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
    may_have_data   = valid_i & pa_valid_i & ((done_i & ~faulted_i) | inflight_i);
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

  // STORE-LOAD SOURCE AGE
  // A load that forwarded everything from the SQ is stale only when its store is older than the
  // checked one. This is worked out in S2 and registered, so that S3 starts the oldest-violator select
  // from flops. A load completing in L3 in this cycle
  // writes its sources at this edge, so its result is taken instead of the queue state. The result
  // is taken whatever its outcome, because S3 reads the age only for a load that is done, and a load
  // that faulted counts whatever its source.
  logic [LQ_DEPTH-1:0][SRC_W-1:0] src_next;
  sq_idx_t [LQ_DEPTH-1:0] fwd_idx_next;
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] older_source;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      src_next[i] = src_i[i];
      fwd_idx_next[i] = fwd_idx_i[i];
      for (int p = 0; p < LD_PIPES; p++) begin
        if (ld_result_i[p].valid && ld_result_i[p].lq_idx == lq_idx_t'(i)) begin
          src_next[i] = ld_result_src_i[p];
          fwd_idx_next[i] = ld_result_fwd_idx_i[p];
        end
      end
      for (int k = 0; k < SEARCHES; k++) begin
        older_source[k][i] = src_next[i][0] || src_next[i][2] ||
            (src_next[i][1] && sq_further_back(sq_tail_i[i], fwd_idx_next[i], search_i[k].sq_idx));
      end
    end
  end

  // S2/S3 REGISTER
  logic [SEARCHES-1:0] search_valid_q;
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] store_hit_q;
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] older_source_q;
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
    store_hit_q    <= store_hit;
    older_source_q <= older_source;
    in_l2_q        <= in_l2;
  end

  // STORE-LOAD, SECOND CYCLE
  // Loads from the L2 stage are in L3 now and are taken whatever their outcome.
  logic [LQ_DEPTH-1:0] store_violator;

  always_comb begin
    store_violator = '0;
    for (int k = 0; k < SEARCHES; k++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (search_valid_q[k] && store_hit_q[k][i] && valid_i[i] &&
            (in_l2_q[i] || (done_i[i] && (faulted_i[i] || older_source_q[k][i])))) begin
          store_violator[i] = 1'b1;
        end
      end
    end
  end

  // LOAD-LOAD, L2
  // The older load's line is looked up while it is in L2, and the younger entries are marked by their
  // LQ position, so that the search in L3 starts from flops. The PA was written at the end of L1 and
  // does not change before L3. Entries allocated in the meantime lie past the tail, so they are
  // younger by position too.
  logic [LD_PIPES-1:0] older_seen_q;  // load in L2 last cycle
  logic [LD_PIPES-1:0] older_translated_q;  // a load with a poisoned base completes with no address
  lq_idx_t [LD_PIPES-1:0] older_idx_q;
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] younger_q;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] older_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_seen_q <= '0;
    end else begin
      older_seen_q <= l2_valid_i;
    end
  end

  logic [LD_PIPES-1:0] older_translated;
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] younger;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] older_line;

  // VECTOR LOAD, V2
  // A vector load access has taken the pipe's slot, so its operation's entry stands in for the L2
  // load when the younger entries are marked. The entry itself has no PA and is never a violator.
  lq_idx_t [LD_PIPES-1:0] older_l2_idx;
  logic [LD_PIPES-1:0] older_vec_q;  // vector access in V3

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      older_l2_idx[p] = vec_l2_valid_i[p] ? vec_l2_lq_idx_i[p] : l2_lq_idx_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_vec_q <= '0;
    end else begin
      older_vec_q <= vec_l2_valid_i;
    end
  end

  // The entry of the L2 load is read by a one-hot AND-OR, because an if per entry synthesizes into a chain
  // of 72 selects.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      logic older_from_head;
      older_translated[p] = 1'b0;
      older_line[p] = '0;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        logic select;
        select = l2_lq_idx_i[p] == lq_idx_t'(i);
        older_translated[p] = older_translated[p] | (select & pa_valid_i[i]);
        older_line[p] = older_line[p] | ({LINE_ADDR_W{select}} & pa_i[i][PA_W-1:LINE_OFF_W]);
      end
      older_from_head = older_l2_idx[p] >= head_i;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        younger[p][i] = from_head[i] == older_from_head ? lq_idx_t'(i) > older_l2_idx[p] :
            older_from_head;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    older_idx_q        <= l2_lq_idx_i;
    older_translated_q <= older_translated;
    younger_q          <= younger;
    older_line_q       <= older_line;
  end

  // LOAD-LOAD, L3
  // A load completing in L3 finds the younger marked loads of its line that have taken data. The
  // low half of a split load counts as a completion of its own line. Only the late outcome gates the
  // search result.
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] load_violator;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] older_line_l3;

  // VECTOR LOAD, V3
  // The access's line comes from the lane's flops, and its read flag is early, so a vector candidate
  // never waits for the late L3 outcome below.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      older_line_l3[p] = older_vec_q[p] ? vec_l3_line_i[p] : older_line_q[p];
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        load_violator[p][i] = mark_i[i] && may_have_data[i] && younger_q[p][i] &&
            pa_i[i][PA_W-1:LINE_OFF_W] == older_line_l3[p];
      end
    end
  end

  // LR READ
  // An LR reads as the ROB head, so every live load is younger and needs no age compare.
  logic [LQ_DEPTH-1:0] lr_violator;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      lr_violator[i] = mark_i[i] && may_have_data[i] && pa_i[i][PA_W-1:LINE_OFF_W] == lr_check_line_i;
    end
  end

  // OLDEST VIOLATOR
  // Each candidate's age key and ROB index are found before its valid, which comes late from L3.
  logic [CANDIDATES-1:0] candidate_found;
  logic [CANDIDATES-1:0] candidate_upper;
  logic [CANDIDATES-1:0] candidate_valid;
  lq_idx_t [CANDIDATES-1:0] candidate_idx;
  logic [CANDIDATES-1:0][KEY_W-1:0] candidate_key;
  rob_idx_t [CANDIDATES-1:0] candidate_rob;
  logic [CANDIDATES-1:0][LQ_DEPTH-1:0] candidate_onehot;

  always_comb begin
    {candidate_found[0], candidate_upper[0], candidate_idx[0]} = oldest(store_violator, from_head);
    for (int p = 0; p < LD_PIPES; p++) begin
      {candidate_found[p+1], candidate_upper[p+1], candidate_idx[p+1]} =
          oldest(load_violator[p], from_head);
    end
    {candidate_found[LR_CAND], candidate_upper[LR_CAND], candidate_idx[LR_CAND]} =
        oldest(lr_violator, from_head);
    candidate_onehot[0] = oldest_onehot(store_violator, from_head);
    for (int p = 0; p < LD_PIPES; p++) begin
      candidate_onehot[p+1] = oldest_onehot(load_violator[p], from_head);
    end
    candidate_onehot[LR_CAND] = oldest_onehot(lr_violator, from_head);
    for (int c = 0; c < CANDIDATES; c++) begin
      candidate_key[c] = {!candidate_upper[c], candidate_idx[c]};
      candidate_rob[c] = '0;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        candidate_rob[c] = candidate_rob[c] | ({ROB_IDX_W{candidate_onehot[c][i]}} & rob_idx_i[i]);
      end
    end
  end

  // Whether each pipe's load completes comes late from L3, so the report is worked out for each
  // combination of the two and picked by them at the very end.
  localparam int unsigned COMBOS = 1 << LD_PIPES;

  logic [CANDIDATES-1:0] candidate_early;  // valid but for the L3 outcome
  logic [  LD_PIPES-1:0] l3_completes;

  always_comb begin
    candidate_early[0] = candidate_found[0];
    for (int p = 0; p < LD_PIPES; p++) begin
      candidate_early[p+1] = candidate_found[p+1] && (older_vec_q[p] ? vec_l3_read_i[p] :
          older_seen_q[p] && older_translated_q[p] && ld_result_i[p].lq_idx == older_idx_q[p]);
      l3_completes[p] = ld_result_i[p].valid &&
          (ld_result_i[p].outcome == LD_DONE ||
           (ld_result_i[p].outcome == LD_REPLAY && ld_result_i[p].reason == RP_SPLIT));
    end
    candidate_early[LR_CAND] = candidate_found[LR_CAND] && lr_check_valid_i;
    candidate_valid = candidate_early;
    for (int p = 0; p < LD_PIPES; p++) begin
      candidate_valid[p+1] = candidate_early[p+1] && (l3_completes[p] || older_vec_q[p]);
    end
  end

  // Candidate c goes ahead of d when it is older, or the same entry with the lower number.
  logic [CANDIDATES-1:0][CANDIDATES-1:0] ahead;
  logic [COMBOS-1:0][CANDIDATES-1:0] combo_wins;
  rob_idx_t [COMBOS-1:0] combo_rob;
  lq_idx_t [COMBOS-1:0] combo_idx;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      for (int d = 0; d < CANDIDATES; d++) begin
        ahead[c][d] = c < d ? candidate_key[c] <= candidate_key[d] : candidate_key[c] < candidate_key[d];
      end
    end
    for (int m = 0; m < COMBOS; m++) begin
      logic [CANDIDATES-1:0] assumed;
      assumed = candidate_early;
      for (int p = 0; p < LD_PIPES; p++) begin
        assumed[p+1] = candidate_early[p+1] && (m[p] || older_vec_q[p]);
      end
      combo_rob[m] = '0;
      combo_idx[m] = '0;
      for (int c = 0; c < CANDIDATES; c++) begin
        combo_wins[m][c] = assumed[c];
        for (int d = 0; d < CANDIDATES; d++) begin
          if (d != c && assumed[d] && !ahead[c][d]) begin
            combo_wins[m][c] = 1'b0;
          end
        end
        if (combo_wins[m][c]) begin
          combo_rob[m] = combo_rob[m] | candidate_rob[c];
          combo_idx[m] = combo_idx[m] | candidate_idx[c];
        end
      end
    end
  end

  logic [CANDIDATES-1:0] wins;
  lq_idx_t report_idx;

  assign ordrep_valid_o   = |candidate_valid;
  assign ordrep_rob_idx_o = combo_rob[l3_completes];
  assign wins             = combo_wins[l3_completes];
  assign report_idx       = combo_idx[l3_completes];

  // ASSERTIONS
  logic [LQ_DEPTH-1:0] from_head_now;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      from_head_now[i] = lq_idx_t'(i) >= head_i;
    end
  end

  `LCR_ASSERT(report_is_live, !ordrep_valid_o || valid_i[report_idx])
  `LCR_ASSERT_ONEHOT0(one_winner, wins)
  `LCR_ASSERT(winner_when_valid, ordrep_valid_o == |wins)
  `LCR_ASSERT(head_in_range, head_i <= LQ_IDX_W'(LQ_DEPTH - 1))
  `LCR_ASSERT(from_head_matches, from_head_i == from_head_now)
  for (genvar c = 0; c < CANDIDATES; c++) begin : g_assert_candidate
    `LCR_ASSERT(onehot_matches_index,
                !candidate_early[c] || candidate_onehot[c] == LQ_DEPTH'(1) << candidate_idx[c])
  end
  `LCR_COVER(store_load_violation, candidate_valid[0])
  `LCR_COVER(load_load_violation, |candidate_valid[LD_PIPES:1])
  `LCR_COVER(lr_violation, candidate_valid[LR_CAND])
  `LCR_COVER(two_searches, &search_valid_q)
  `LCR_COVER(violations_meet, candidate_valid[0] && |candidate_valid[LD_PIPES:1])
  `LCR_COVER(violator_from_l2, |(store_violator & in_l2_q))
  `LCR_COVER(faulted_violator, |(store_violator & faulted_i))
  `LCR_COVER(forward_from_younger_store,
             |(store_hit_q[0] & done_i & ~store_violator & ~in_l2_q) && search_valid_q[0])
  `LCR_ASSERT_KNOWN(report_known, ordrep_valid_o)
  `LCR_ASSERT(vector_access_alone, (vec_l2_valid_i & l2_valid_i) == '0)
  `LCR_ASSERT(vector_read_alone, (older_vec_q & older_seen_q) == '0)
  `LCR_COVER(vector_load_load_violation, |(candidate_valid[LD_PIPES:1] & older_vec_q))
  `LCR_COVER(vector_store_load_violation,
             search_valid_q[1] && !search_valid_q[0] && |store_violator)

endmodule
