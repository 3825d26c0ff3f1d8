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

    // LOADS IN L2 TO L4
    input logic [LD_PIPES-1:0] l2_valid_i,
    input lq_idx_t [LD_PIPES-1:0] l2_lq_idx_i,
    input lcr_ord_load_t [LD_PIPES-1:0] l3_load_i,  // from the pipe's flops
    input logic [LD_PIPES-1:0] l3_done_i,  // the L3 pass completes the load
    input logic [LD_PIPES-1:0] l3_fault_i,
    input lcr_ord_load_t [LD_PIPES-1:0] l4_load_i,
    input lcr_ld_result_t [LD_PIPES-1:0] ld_result_i,  // L4
    input logic [LD_PIPES-1:0][SRC_W-1:0] ld_result_src_i,
    input sq_idx_t [LD_PIPES-1:0] ld_result_fwd_idx_i,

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
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = LQ_DEPTH / GROUP_W;

  // Lowest set bit as a one-hot vector. Each group of eight and then the group are picked with every
  // choice made from an OR of the bits below it, so no step waits for the previous one.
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

  // STORE-LOAD, LOADS IN L3
  // A load in L3 has its data, but its result may reach the entry only after the next edge. It is
  // compared by its own address and ROB index and counts whatever its outcome, so the check does not
  // depend on the stage in which the pipe writes the queue.
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] l3_hit;

  always_comb begin
    l3_hit = '0;
    for (int k = 0; k < SEARCHES; k++) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        logic [WORDS-1:0][7:0] store_words;
        logic [15:0] bytes;
        logic [2:0] word;
        logic [7:0] next_word;
        rob_idx_t age;
        logic hit;
        store_words = search_i[k].mask;
        age = l3_load_i[p].rob_idx - rob_head_i;
        bytes = ((16'd1 << (1 << l3_load_i[p].size)) - 16'd1) << l3_load_i[p].pa[2:0];
        word = l3_load_i[p].pa[LINE_OFF_W-1:3];
        next_word = (word == 3'(WORDS - 1)) ? 8'h00 : store_words[word+3'd1];
        hit = l3_load_i[p].valid && (|(store_words[word] & bytes[7:0]) | |(next_word & bytes[15:8])) &&
            l3_load_i[p].pa[PA_W-1:LINE_OFF_W] == search_i[k].line &&
            age > search_age[k];
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (hit && l3_load_i[p].lq_idx == lq_idx_t'(i)) begin
            l3_hit[k][i] = 1'b1;
          end
        end
      end
    end
  end

  // STORE-LOAD SOURCE AGE
  // A load that forwarded everything from the SQ is stale only when its store is older than the
  // checked one. This is worked out in S2 and registered, so that S3 starts the oldest-violator select
  // from flops. A load in L4 in this cycle writes its sources at this edge, so its result is taken
  // instead of the queue state. The result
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
  logic [SEARCHES-1:0][LQ_DEPTH-1:0] l3_hit_q;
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
    l3_hit_q       <= l3_hit;
    older_source_q <= older_source;
    in_l2_q        <= in_l2;
  end

  // STORE-LOAD, SECOND CYCLE
  // Loads from the L2 and L3 stages are taken whatever their outcome.
  logic [LQ_DEPTH-1:0] store_violator;

  always_comb begin
    store_violator = '0;
    for (int k = 0; k < SEARCHES; k++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (search_valid_q[k] && valid_i[i] && (l3_hit_q[k][i] || (store_hit_q[k][i] &&
            (in_l2_q[i] || (done_i[i] && (faulted_i[i] || older_source_q[k][i])))))) begin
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
  // low half of a split load counts as a completion of its own line. The result reaches the queue
  // only in L4, so the pipe's L3 outcome gates the search.
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] load_violator;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] older_line_l3;
  logic [LD_PIPES-1:0] load_found;

  // VECTOR LOAD, V3
  // The access's line and its read flag come from the lane's flops.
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
      load_found[p] = older_vec_q[p] ? vec_l3_read_i[p] :
          older_seen_q[p] && older_translated_q[p] && l3_load_i[p].valid && l3_done_i[p] &&
          !l3_fault_i[p] && l3_load_i[p].lq_idx == older_idx_q[p];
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

  // L3/L4 REGISTER
  // The load-load and LR hits are registered with their valids, so the report of a completion in L3
  // comes one cycle later and the select below reads only flops.
  logic [LD_PIPES-1:0] load_found_q;
  logic [LD_PIPES-1:0] load_vec_q;  // the hits of a vector access
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] load_violator_q;
  logic lr_found_q;
  logic [LQ_DEPTH-1:0] lr_violator_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_found_q    <= '0;
      load_vec_q      <= '0;
      load_violator_q <= '0;
      lr_found_q      <= 1'b0;
      lr_violator_q   <= '0;
    end else begin
      load_found_q    <= load_found;
      load_vec_q      <= older_vec_q;
      load_violator_q <= load_violator;
      lr_found_q      <= lr_check_valid_i;
      lr_violator_q   <= lr_violator;
    end
  end

  // OLDEST VIOLATOR
  // Every hit vector comes from flops, and an entry killed or freed since its hit no longer counts.
  logic [LD_PIPES-1:0][LQ_DEPTH-1:0] load_candidate;
  logic [LQ_DEPTH-1:0] lr_candidate;
  logic [LQ_DEPTH-1:0] violator;
  logic [LQ_DEPTH-1:0] report_onehot;

  always_comb begin
    violator = store_violator;
    for (int p = 0; p < LD_PIPES; p++) begin
      load_candidate[p] = load_found_q[p] ? load_violator_q[p] & valid_i : '0;
      violator = violator | load_candidate[p];
    end
    lr_candidate = lr_found_q ? lr_violator_q & valid_i : '0;
    violator = violator | lr_candidate;
    report_onehot = oldest_onehot(violator, from_head);
    ordrep_rob_idx_o = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      ordrep_rob_idx_o = ordrep_rob_idx_o | ({ROB_IDX_W{report_onehot[i]}} & rob_idx_i[i]);
    end
  end

  assign ordrep_valid_o = |violator;

  // ASSERTIONS
  logic [LQ_DEPTH-1:0] from_head_now;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      from_head_now[i] = lq_idx_t'(i) >= head_i;
    end
  end

  `LCR_ASSERT(report_is_live, !ordrep_valid_o || |(report_onehot & valid_i))
  `LCR_ASSERT_ONEHOT0(one_winner, report_onehot)
  `LCR_ASSERT(winner_when_valid, ordrep_valid_o == |report_onehot)
  `LCR_ASSERT(head_in_range, head_i <= LQ_IDX_W'(LQ_DEPTH - 1))
  `LCR_ASSERT(from_head_matches, from_head_i == from_head_now)
  `LCR_COVER(store_load_violation, |store_violator)
  `LCR_COVER(load_load_violation, |load_candidate)
  `LCR_COVER(lr_violation, |lr_candidate)
  `LCR_COVER(two_searches, &search_valid_q)
  `LCR_COVER(violations_meet, |store_violator && |load_candidate)
  `LCR_COVER(violator_from_l2, |(store_violator & in_l2_q))
  `LCR_COVER(violator_from_l3, search_valid_q[0] && |(l3_hit_q[0] & valid_i & ~store_hit_q[0]))
  `LCR_COVER(faulted_violator, |(store_violator & faulted_i))
  `LCR_COVER(forward_from_younger_store,
             |(store_hit_q[0] & done_i & ~store_violator & ~in_l2_q) && search_valid_q[0])
  `LCR_ASSERT_KNOWN(report_known, ordrep_valid_o)
  `LCR_ASSERT(vector_access_alone, (vec_l2_valid_i & l2_valid_i) == '0)
  `LCR_ASSERT(vector_read_alone, (older_vec_q & older_seen_q) == '0)
  `LCR_COVER(vector_load_load_violation, |(load_found_q & load_vec_q) && |load_candidate)
  `LCR_COVER(vector_store_load_violation,
             search_valid_q[1] && !search_valid_q[0] && |store_violator)

  // A load in L4 is checked through its entry, which must still be in flight with the ROB index,
  // size and 8-byte word of the pass. A split half reads its word from an address rounded down.
`ifndef LCR_SYNTHESIS
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_taps
    for (genvar stage = 0; stage < 2; stage++) begin : g_stage
      lcr_ord_load_t tap;
      assign tap = (stage == 0) ? l3_load_i[p] : l4_load_i[p];

      `LCR_ASSERT(tap_in_flight,
                  tap.valid |-> valid_i[tap.lq_idx] && inflight_i[tap.lq_idx] &&
                                 rob_idx_i[tap.lq_idx] == tap.rob_idx)
      `LCR_ASSERT(tap_address,
                  tap.valid && pa_valid_i[tap.lq_idx] |-> pa_i[tap.lq_idx][PA_W-1:3] == tap.pa[PA_W-1:3] &&
                               size_i[tap.lq_idx] == tap.size)
    end
  end
`endif

endmodule
