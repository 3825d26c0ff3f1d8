// Replay wake-up and oldest-ready selection for the load queue.
module lcr_replay
  import lcr_pkg::*;
#(
    localparam int unsigned WAKE_TAG_W = 6,  // width of lcr_ld_result_t.wake_tag
    localparam int unsigned PIPE_W = $clog2(LD_PIPES)
) (
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ENTRY STATE
    input lq_idx_t                                    head_i,
    input logic        [LQ_DEPTH-1:0]                 valid_i,
    input logic        [LQ_DEPTH-1:0]                 waiting_i,
    input logic        [LQ_DEPTH-1:0]                 ready_i,
    input lcr_replay_e [LQ_DEPTH-1:0]                 reason_i,
    input logic        [LQ_DEPTH-1:0][WAKE_TAG_W-1:0] tag_i,
    input rob_idx_t    [LQ_DEPTH-1:0]                 rob_idx_i,
    input logic        [LQ_DEPTH-1:0][    PIPE_W-1:0] pipe_i,
    input logic        [LQ_DEPTH-1:0]                 kill_i,

    // EVENTS
    input lcr_wake_t                     wake_i,
    input rob_idx_t                      rob_head_i,
    input lcr_ld_result_t [LD_PIPES-1:0] result_i,

    // WAKE-UP
    output logic [LQ_DEPTH-1:0] wake_o,        // waiting entry whose condition holds now
    output logic [LQ_DEPTH-1:0] late_ready_o,  // replay result of the last cycle, ready
    output logic [LQ_DEPTH-1:0] late_wait_o,   // replay result of the last cycle, waiting

    // SELECTION
    output logic [LD_PIPES-1:0] take_valid_o,  // pick made this cycle, flush not applied
    output lq_idx_t [LD_PIPES-1:0] take_idx_o,
    output logic [LD_PIPES-1:0] take_ecc_o,  // the pick is this cycle's RP_ECC result
    output logic [LD_PIPES-1:0] search_valid_o,  // oldest ready entry, before the RP_ECC bypass
    output lq_idx_t [LD_PIPES-1:0] search_idx_o,
    output lcr_replay_pick_t [LD_PIPES-1:0] replay_pick_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WAKE_HISTORY = 3;
  localparam int unsigned SQ_DATA_PORTS = 2;  // store-data wake slots of lcr_wake_t
  localparam int unsigned SQ_SLOTS = 1 << SQ_IDX_W;
  localparam int unsigned MISS_WAKES = 1 << MISS_WAKE_W;
  localparam int unsigned LQ_SLOTS = 1 << LQ_IDX_W;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = LQ_DEPTH / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_W);

  typedef struct packed {
    logic [WALKS-1:0]      walk;
    logic                  walk_any;
    logic                  mshr_freed;
    logic [MISS_WAKES-1:0] fill;        // by wake id
    logic [SQ_SLOTS-1:0]   store;       // data written or entry left
    logic                  fence;
  } wake_event_t;

  typedef struct packed {
    logic    found;
    lq_idx_t idx;
  } first_t;

  typedef struct packed {
    logic                  valid;
    lq_idx_t               lq_idx;
    lcr_replay_e           reason;
    logic [WAKE_TAG_W-1:0] tag;
  } late_result_t;

  // Wake condition of one entry against a set of events
  function automatic logic wake_match(lcr_replay_e reason, logic [WAKE_TAG_W-1:0] tag,
                                      logic at_head, wake_event_t events);
    logic match;
    case (reason)
      RP_TLB:       match = events.walk[tag[WALK_ID_W-1:0]];
      RP_WALK_FULL: match = events.walk_any;
      RP_MSHR_FULL: match = events.mshr_freed;
      RP_MSHR:      match = events.fill[tag[MISS_WAKE_W-1:0]];
      RP_STORE:     match = events.store[tag[SQ_IDX_W-1:0]];
      RP_FENCE:     match = events.fence;
      RP_HEAD:      match = at_head;
      default:      match = 1'b1;
    endcase
    return match;
  endfunction

  // Lowest set bit, as a one-hot search in groups of eight and then across the groups
  function automatic first_t first_set(logic [LQ_DEPTH-1:0] bits);
    logic   [GROUPS-1:0]                  group_any;
    logic   [GROUPS-1:0][GROUP_IDX_W-1:0] group_first;
    first_t                               result;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |bits[g*GROUP_W+:GROUP_W];
      group_first[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (bits[g*GROUP_W+b]) group_first[g] = GROUP_IDX_W'(b);
      end
    end
    result = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        result.found = 1'b1;
        result.idx   = lq_idx_t'(g * GROUP_W) + lq_idx_t'(group_first[g]);
      end
    end
    return result;
  endfunction

  // EVENTS OF THIS CYCLE
  // The history holds one cycle more than the window, because a result is checked against its window
  // in the cycle after it.
  wake_event_t events_now;
  wake_event_t events_window;
  wake_event_t [WAKE_HISTORY:0] history_q;

  always_comb begin
    events_now = '0;
    if (wake_i.walk_done.valid) begin
      events_now.walk[wake_i.walk_done.id] = 1'b1;
      events_now.walk_any = 1'b1;
    end
    events_now.mshr_freed = wake_i.mshr_freed;
    if (wake_i.fill_valid) begin
      events_now.fill[wake_i.fill_mshr] = 1'b1;
    end
    for (int k = 0; k < SQ_DATA_PORTS; k++) begin
      if (wake_i.sq_data_valid[k]) begin
        events_now.store[wake_i.sq_data_idx[k]] = 1'b1;
      end
    end
    if (wake_i.sq_leave_valid) begin
      events_now.store[wake_i.sq_leave_idx] = 1'b1;
    end
    events_now.fence = wake_i.fence_done;
  end

  // EVENT HISTORY
  // A pass looks up its resource in L1 or L2 and reports in L3, so an event of the last three
  // cycles may have come too late for it. A result naming such an event is ready at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[WAKE_HISTORY-1:0], events_now};
    end
  end

  // WAKE-UP OF WAITING ENTRIES
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      wake_o[i] = waiting_i[i] &&
          wake_match(reason_i[i], tag_i[i], rob_idx_i[i] == rob_head_i, events_now);
    end
  end

  // REGISTERED REPLAY RESULTS
  // The L3 outcome comes late from the data banks, so a replay result is written into the entry one
  // cycle later. In that cycle it is checked against the events of its own cycle and the three
  // before, now all in the history, and a result ready at once is offered to the search, which keeps
  // the pick at t+2. Events of the later cycle, and the head condition, make it ready at the next
  // edge, as they would wake a waiting entry.
  late_result_t [LD_PIPES-1:0] late_q;
  logic [LD_PIPES-1:0] late_now;  // ready at once by the window of the result's own cycle
  logic [LD_PIPES-1:0] late_next;
  logic [LQ_DEPTH-1:0] late_offer;

  always_comb begin
    events_window = '0;
    for (int h = 0; h <= WAKE_HISTORY; h++) begin
      events_window = events_window | history_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        late_q[p].valid <= result_i[p].valid && result_i[p].outcome == LD_REPLAY &&
            result_i[p].reason != RP_ECC;
        late_q[p].lq_idx <= result_i[p].lq_idx;
        late_q[p].reason <= result_i[p].reason;
        late_q[p].tag <= result_i[p].wake_tag;
      end
    end
  end

  // ROB head match of every entry, padded with zeros for reads by index
  logic [LQ_SLOTS-1:0] at_head_view;

  always_comb begin
    at_head_view = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      at_head_view[i] = rob_idx_i[i] == rob_head_i;
    end
  end

  always_comb begin
    late_ready_o = '0;
    late_wait_o  = '0;
    late_offer   = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      late_now[p] = wake_match(late_q[p].reason, late_q[p].tag, 1'b0, events_window);
      late_next[p] = late_now[p] ||
          wake_match(late_q[p].reason, late_q[p].tag, at_head_view[late_q[p].lq_idx], events_now);
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (late_q[p].valid && late_q[p].lq_idx == lq_idx_t'(i) && valid_i[i]) begin
          late_ready_o[i] = late_next[p];
          late_wait_o[i]  = !late_next[p];
          late_offer[i]   = late_now[p];
        end
      end
    end
  end

  // OLDEST READY PER PIPE
  // Ages run from the head around the ring, so the first request at or above the head is the
  // oldest, and only when there is none does the first request below the head win. The flush is
  // left out of the search and applied only to the pick register. When the oldest ready entry is
  // killed, so is every younger one, and dropping the pick loses nothing.
  logic             [LQ_DEPTH-1:0]               above_head;
  logic             [LD_PIPES-1:0][LQ_DEPTH-1:0] request;
  first_t           [LD_PIPES-1:0]               first_above;
  first_t           [LD_PIPES-1:0]               first_any;
  logic             [LD_PIPES-1:0]               ecc_bypass;
  lcr_replay_pick_t [LD_PIPES-1:0]               pick_d;
  lcr_replay_pick_t [LD_PIPES-1:0]               pick_q;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      above_head[i] = lq_idx_t'(i) >= head_i;
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        request[p][i] = (ready_i[i] || late_offer[i]) && (pipe_i[i] == PIPE_W'(p));
      end
      first_above[p] = first_set(request[p] & above_head);
      first_any[p]   = first_set(request[p]);
    end
  end

  // CORRECTABLE ERROR BYPASS
  // A correctable-error result takes its pipe's next slot directly, ahead of every ready entry,
  // because the corrected word waits in that pipe's buffer. When a flush kills that entry the slot
  // stays empty, which keeps the flush off the path into the queue state.
  logic [LQ_SLOTS-1:0] kill_view;  // padded with zeros for reads by index

  assign kill_view  = $bits(kill_view)'(kill_i);
  assign take_ecc_o = ecc_bypass;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ecc_bypass[p] = result_i[p].valid && result_i[p].outcome == LD_REPLAY &&
          result_i[p].reason == RP_ECC;

      search_valid_o[p] = first_any[p].found;
      search_idx_o[p] = first_above[p].found ? first_above[p].idx : first_any[p].idx;
      take_valid_o[p] = ecc_bypass[p] || search_valid_o[p];
      if (ecc_bypass[p]) begin
        take_idx_o[p] = result_i[p].lq_idx;
      end else begin
        take_idx_o[p] = search_idx_o[p];
      end

      // Both candidates look up their kill before the late bypass picks one of them.
      pick_d[p].valid = ecc_bypass[p] ? !kill_view[result_i[p].lq_idx] :
          search_valid_o[p] && !kill_view[search_idx_o[p]];
      pick_d[p].lq_idx = take_idx_o[p];
    end
  end

  // PICK REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_d;
    end
  end

  assign replay_pick_o = pick_q;

  // ASSERTIONS
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_pipe
    `LCR_ASSERT(pick_in_range, !pick_d[p].valid || pick_d[p].lq_idx <= LQ_IDX_W'(LQ_DEPTH - 1))
    `LCR_ASSERT(pick_bound_to_pipe, !pick_d[p].valid || pipe_i[pick_d[p].lq_idx] == PIPE_W'(p))
    `LCR_ASSERT(pick_not_killed, !pick_d[p].valid || !kill_i[pick_d[p].lq_idx])
    `LCR_ASSERT(store_tag_in_range,
                !(result_i[p].valid && result_i[p].outcome == LD_REPLAY &&
                  result_i[p].reason == RP_STORE) ||
                result_i[p].wake_tag < WAKE_TAG_W'(SQ_DEPTH))
    `LCR_ASSERT_KNOWN(pick_known, pick_q[p].valid)
    `LCR_ASSERT(take_ecc_is_take, !take_ecc_o[p] || take_valid_o[p])
    `LCR_COVER(ecc_bypass_taken, ecc_bypass[p])
    `LCR_COVER(pick_wraps, pick_d[p].valid && !ecc_bypass[p] && !first_above[p].found)
    `LCR_COVER(
        result_ready_from_history,
        late_q[p].valid && late_q[p].reason inside {RP_TLB, RP_MSHR, RP_STORE} && !wake_match(
        late_q[p].reason, late_q[p].tag, 1'b0, history_q[0]) && late_now[p])
    `LCR_COVER(late_result_offered,
               late_q[p].valid && late_now[p] && take_valid_o[p] &&
               !ecc_bypass[p] && take_idx_o[p] == late_q[p].lq_idx)
  end

  `LCR_ASSERT(picks_differ,
              !(pick_d[0].valid && pick_d[1].valid) || pick_d[0].lq_idx != pick_d[1].lq_idx)
  `LCR_ASSERT(ready_not_waiting, (ready_i & waiting_i) == '0)
  `LCR_COVER(both_pipes_pick, pick_d[0].valid && pick_d[1].valid)

endmodule
