// Load queue allocation, commit, flush rollback, free count and the head entry's ROB index.
module lcr_lq_ring
  import lcr_pkg::*;
#(
    localparam int unsigned COMMIT_CNT_W = $clog2(COMMIT_LQ_W + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // DISPATCH
    input lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input logic disp_fire_i,
    output lq_idx_t [DISPATCH_W-1:0] alloc_idx_o,
    output logic [DISPATCH_W-1:0] alloc_valid_o,  // k-th entry allocated this cycle
    output logic [LQ_CNT_W-1:0] free_o,
    output logic [DISPATCH_W-1:0][LQ_DEPTH-1:0] slot_entry_o,  // entry that each load slot names
    output logic [LQ_DEPTH-1:0] alloc_o,  // entries allocated this cycle

    // ENTRY STATE
    input logic     [LQ_DEPTH-1:0] valid_i,
    input rob_idx_t [LQ_DEPTH-1:0] rob_idx_i,

    // COMMIT AND FLUSH
    input  rob_idx_t                    rob_head_i,
    input  logic     [COMMIT_CNT_W-1:0] commit_lq_cnt_i,
    input  logic                        flush_valid_i,
    input  rob_idx_t                    flush_rob_idx_i,
    output logic     [    LQ_DEPTH-1:0] kill_o,
    output logic     [    LQ_DEPTH-1:0] commit_clear_o,   // entries committed this cycle

    // HEAD
    output lq_idx_t                 head_o,
    output logic     [LQ_DEPTH-1:0] from_head_o,    // entries at or above the head, registered
    output rob_idx_t                head_rob_idx_o
);

  `include "lcr_assert.svh"

  localparam int unsigned STEP_W = $clog2(DISPATCH_W + 1);
  localparam int unsigned RING_SUM_W = LQ_IDX_W + 1;
  localparam int unsigned LQ_SLOTS = 1 << LQ_IDX_W;
  localparam int unsigned COMMIT_SLOTS = 1 << COMMIT_CNT_W;

  // Ring position plus a step of up to seven
  function automatic lq_idx_t ring_add(lq_idx_t base, logic [STEP_W-1:0] step);
    logic [RING_SUM_W-1:0] sum;
    sum = {1'b0, base} + RING_SUM_W'(step);
    if (sum >= RING_SUM_W'(LQ_DEPTH)) begin
      sum = sum - RING_SUM_W'(LQ_DEPTH);
    end
    return sum[LQ_IDX_W-1:0];
  endfunction

  // Entries from first up to, not including, last
  function automatic logic [LQ_CNT_W-1:0] ring_distance(lq_idx_t first, lq_idx_t last);
    if (last >= first) begin
      return LQ_CNT_W'(last - first);
    end
    return LQ_CNT_W'(LQ_DEPTH) - LQ_CNT_W'(first - last);
  endfunction

  // POINTERS
  lq_idx_t head_q;
  lq_idx_t head_d;
  lq_idx_t tail;
  lq_idx_t [DISPATCH_W-1:0] alloc_idx_q;  // tail, tail+1, tail+2, tail+3
  lq_idx_t [DISPATCH_W-1:0] alloc_idx_d;
  logic [LQ_CNT_W-1:0] free_q;
  logic [LQ_CNT_W-1:0] free_d;

  assign tail = alloc_idx_q[0];

  // Arrays read by index are padded with zero entries to a power of two, so an index past the last
  // entry reads zero in simulation and in the netlist alike.
  rob_idx_t [LQ_SLOTS-1:0] rob_idx_view;
  logic [LQ_SLOTS-1:0] valid_view;

  assign rob_idx_view = $bits(rob_idx_view)'(rob_idx_i);
  assign valid_view   = $bits(valid_view)'(valid_i);

  // DISPATCH
  // The entries at tail+k are decoded from registered pointers, and each load slot picks the
  // decoded entry of its rank. Acceptance and flush gate only the valid bits. Payload is written
  // into any free entry a load slot names, which is harmless because free payload is never read.
  // Ranks and the load count are one-hot and built without an adder, to keep the paths from the
  // dispatch register to the valid bits, the pointers and the head's ROB index short.
  logic disp_accept;
  logic [DISPATCH_W-1:0] slot_load;
  logic [DISPATCH_W-1:0] slot_alloc;
  logic [DISPATCH_W-1:0][DISPATCH_W:0] rank_onehot;  // loads in the slots below, one-hot
  logic [DISPATCH_W-1:0][LQ_DEPTH-1:0] rank_entry;
  logic [DISPATCH_W-1:0][LQ_DEPTH-1:0] slot_entry;
  logic [DISPATCH_W:0] load_onehot;  // loads in the group, one-hot
  logic [DISPATCH_W:0] alloc_onehot;  // loads allocated, one-hot
  logic [DISPATCH_W-1:0] alloc_valid;
  logic any_alloc;

  assign disp_accept = disp_fire_i && !flush_valid_i;

  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        rank_entry[k][i] = alloc_idx_q[k] == lq_idx_t'(i);
      end
    end
  end

  always_comb begin
    load_onehot = (DISPATCH_W + 1)'(1);
    for (int s = 0; s < DISPATCH_W; s++) begin
      slot_load[s] = disp_i[s].valid && disp_i[s].op inside {OP_LOAD, OP_VLOAD};
      slot_alloc[s] = disp_accept && slot_load[s];
      rank_onehot[s] = load_onehot;
      load_onehot = slot_load[s] ? load_onehot << 1 : load_onehot;
    end
  end

  always_comb begin
    slot_entry = '0;
    for (int s = 0; s < DISPATCH_W; s++) begin
      for (int k = 0; k <= s; k++) begin
        slot_entry[s] = slot_entry[s] | (slot_load[s] && rank_onehot[s][k] ? rank_entry[k] : '0);
      end
    end
  end

  // The k-th entry from the tail is allocated when more than k loads are accepted.
  always_comb begin
    alloc_onehot = disp_accept ? load_onehot : (DISPATCH_W + 1)'(1);
    alloc_valid  = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      for (int count = k + 1; count <= DISPATCH_W; count++) begin
        alloc_valid[k] = alloc_valid[k] | (disp_accept && load_onehot[count]);
      end
    end
    any_alloc = alloc_valid[0];
    alloc_o   = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      alloc_o = alloc_o | (alloc_valid[k] ? rank_entry[k] : '0);
    end
  end

  assign alloc_valid_o = alloc_valid;
  assign slot_entry_o  = slot_entry;

  // COMMIT
  // The head is decoded once, and the entries at head+c are the decode rotated by c.
  logic [LQ_DEPTH-1:0] head_entry;
  logic [COMMIT_LQ_W:0][LQ_DEPTH-1:0] head_plus_entry;
  logic [COMMIT_LQ_W-1:0] commit_slot;
  lq_idx_t [COMMIT_LQ_W-1:0] commit_pos;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      head_entry[i] = head_q == lq_idx_t'(i);
    end
    for (int c = 0; c <= COMMIT_LQ_W; c++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        head_plus_entry[c][i] = head_entry[(i+LQ_DEPTH-c)%LQ_DEPTH];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < COMMIT_LQ_W; k++) begin
      commit_slot[k] = COMMIT_CNT_W'(k) < commit_lq_cnt_i;
      commit_pos[k]  = ring_add(head_q, STEP_W'(k));
    end
  end

  always_comb begin
    commit_clear_o = '0;
    for (int k = 0; k < COMMIT_LQ_W; k++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (commit_slot[k] && head_plus_entry[k][i]) begin
          commit_clear_o[i] = 1'b1;
        end
      end
    end
  end

  // FLUSH
  // Every live entry is at or younger than the head entry, so ages are taken from the head entry's
  // ROB index, which is registered. Each entry then needs only compares of its index with that one
  // and with the flush index. A flush at or older than the head entry kills every entry.
  logic [LQ_DEPTH-1:0] kill;
  logic [LQ_DEPTH-1:0] kill_start;
  logic any_kill;
  rob_idx_t head_rob_q;  // ROB index of the head entry
  rob_idx_t head_rob_d;
  logic flush_kills_all;

  assign flush_kills_all = rob_at_or_younger(head_rob_q, flush_rob_idx_i, rob_head_i);

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      kill[i] = flush_valid_i && valid_i[i] &&
          (flush_kills_all || rob_at_or_younger(rob_idx_i[i], flush_rob_idx_i, head_rob_q));
    end
  end

  // Killed entries form one run that ends at the tail. The run starts at a killed entry that is the
  // head or follows a live entry, and that start becomes the new tail.
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      kill_start[i] = kill[i] && (lq_idx_t'(i) == head_q || !kill[(i+LQ_DEPTH-1)%LQ_DEPTH]);
    end
  end

  // The youngest entry is killed whenever any entry is, so its own test gives the flush select
  // without waiting for an OR over the queue. Its index, tail minus one, is kept in a register.
  lq_idx_t youngest;
  lq_idx_t youngest_q;
  lq_idx_t youngest_d;
  lq_idx_t rollback_youngest;

  assign youngest = youngest_q;
  assign any_kill = flush_valid_i && valid_view[youngest] && (flush_kills_all || rob_at_or_younger(
      rob_idx_view[youngest], flush_rob_idx_i, head_rob_q
  ));
  assign kill_o = kill;

  // POINTER UPDATE
  // The rollback selects among values precomputed for every start of the killed run, commits
  // included, and the dispatch step among tail+0 to tail+7. No adder follows the flush, and none
  // follows the count of loads dispatched, which arrives late from the dispatch register.
  logic [LQ_DEPTH-1:0][LQ_CNT_W-1:0] free_after_rollback;  // if the killed run starts here
  logic [DISPATCH_W:0][LQ_CNT_W-1:0] free_after_alloc;  // if this many loads are allocated
  lq_idx_t [2*DISPATCH_W-1:0] tail_plus;
  lq_idx_t [DISPATCH_W-1:0] rollback_idx;
  logic [LQ_CNT_W-1:0] rollback_free;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      free_after_rollback[i] = LQ_CNT_W'(LQ_DEPTH) - ring_distance(head_q, lq_idx_t'(i)) +
          LQ_CNT_W'(commit_lq_cnt_i);
    end
    for (int j = 0; j < 2 * DISPATCH_W; j++) begin
      tail_plus[j] = ring_add(tail, STEP_W'(j));
    end
    for (int count = 0; count <= DISPATCH_W; count++) begin
      free_after_alloc[count] = free_q + LQ_CNT_W'(commit_lq_cnt_i) - LQ_CNT_W'(count);
    end
  end

  always_comb begin
    rollback_idx = '0;
    rollback_free = '0;
    rollback_youngest = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (kill_start[i]) begin
        rollback_free = rollback_free | free_after_rollback[i];
        rollback_youngest = rollback_youngest | lq_idx_t'((i + LQ_DEPTH - 1) % LQ_DEPTH);
        for (int k = 0; k < DISPATCH_W; k++) begin
          rollback_idx[k] = rollback_idx[k] | lq_idx_t'((i + k) % LQ_DEPTH);
        end
      end
    end
  end

  // The count of loads dispatched selects by AND-OR rather than by index, because the reference for the
  // equivalence check reads an index only over the counts that it can reach and leaves the rest x.
  lq_idx_t [DISPATCH_W-1:0] tail_after_alloc;
  logic [LQ_CNT_W-1:0] free_alloc;
  lq_idx_t youngest_alloc;

  always_comb begin
    tail_after_alloc = '0;
    free_alloc = '0;
    youngest_alloc = alloc_onehot[0] ? youngest_q : '0;
    for (int count = 0; count <= DISPATCH_W; count++) begin
      for (int k = 0; k < DISPATCH_W; k++) begin
        tail_after_alloc[k] = tail_after_alloc[k] | (alloc_onehot[count] ? tail_plus[count+k] : '0);
      end
      free_alloc = free_alloc | (alloc_onehot[count] ? free_after_alloc[count] : '0);
    end
    for (int count = 1; count <= DISPATCH_W; count++) begin
      youngest_alloc = youngest_alloc | (alloc_onehot[count] ? tail_plus[count-1] : '0);
    end
  end

  always_comb begin
    head_d = ring_add(head_q, commit_lq_cnt_i);
    for (int k = 0; k < DISPATCH_W; k++) begin
      alloc_idx_d[k] = any_kill ? rollback_idx[k] : tail_after_alloc[k];
    end
    if (any_kill) begin
      free_d = rollback_free;
    end else begin
      free_d = free_alloc;
    end
    youngest_d = any_kill ? rollback_youngest : youngest_alloc;
  end

  // ENTRIES AT OR ABOVE THE NEXT HEAD
  logic [LQ_DEPTH-1:0] from_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_head_q <= '1;
    end else begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        from_head_q[i] <= lq_idx_t'(i) >= head_d;
      end
    end
  end

  // HEAD ROB INDEX
  // The next head is one of the five entries from the head on, or, when the queue runs empty, the
  // first entry allocated in this cycle. Each candidate comes from registered state, and the commit
  // count only selects among them. The dispatch group decides only the last select, from its load
  // slots alone.
  rob_idx_t [COMMIT_SLOTS-1:0] next_head_rob;
  logic [COMMIT_SLOTS-1:0] next_head_live;
  logic [DISPATCH_W-1:0] slot_first_load;
  rob_idx_t first_load_rob;
  rob_idx_t head_rob_kept;
  logic head_takes_alloc;

  always_comb begin
    next_head_rob  = '0;
    next_head_live = '0;
    for (int c = 0; c <= COMMIT_LQ_W; c++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (head_plus_entry[c][i]) begin
          next_head_rob[c]  = next_head_rob[c] | rob_idx_i[i];
          next_head_live[c] = next_head_live[c] | valid_i[i];
        end
      end
    end
    head_rob_kept = next_head_live[commit_lq_cnt_i] ? next_head_rob[commit_lq_cnt_i] : head_rob_q;
    head_takes_alloc = !next_head_live[commit_lq_cnt_i] && any_alloc;
  end

  always_comb begin
    first_load_rob = '0;
    for (int s = 0; s < DISPATCH_W; s++) begin
      slot_first_load[s] = slot_load[s] && rank_onehot[s][0];
      first_load_rob = first_load_rob | (slot_first_load[s] ? disp_i[s].rob_idx : '0);
    end
    head_rob_d = head_takes_alloc ? first_load_rob : head_rob_kept;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      head_rob_q <= '0;
      free_q     <= LQ_CNT_W'(LQ_DEPTH);
      for (int k = 0; k < DISPATCH_W; k++) begin
        alloc_idx_q[k] <= lq_idx_t'(k);
      end
      youngest_q <= lq_idx_t'(LQ_DEPTH - 1);
    end else begin
      head_q      <= head_d;
      head_rob_q  <= head_rob_d;
      free_q      <= free_d;
      alloc_idx_q <= alloc_idx_d;
      youngest_q  <= youngest_d;
    end
  end

  assign alloc_idx_o    = alloc_idx_q;
  assign free_o         = free_q;
  assign head_o         = head_q;
  assign from_head_o    = from_head_q;
  assign head_rob_idx_o = head_rob_q;

  // ASSERTIONS
  `LCR_ASSERT(any_kill_matches, any_kill == |kill)
  `LCR_ASSERT(youngest_matches,
              youngest_q == ((tail == '0) ? lq_idx_t'(LQ_DEPTH - 1) : tail - 1'b1))
  `LCR_ASSERT(head_rob_matches, !valid_i[head_q] || head_rob_q == rob_idx_view[head_q])
  `LCR_ASSERT(free_in_range, free_q <= LQ_CNT_W'(LQ_DEPTH))
  `LCR_ASSERT(occupancy_matches, $countones(valid_i) == LQ_DEPTH - int'(free_q))
  `LCR_ASSERT(tail_in_range, tail <= LQ_IDX_W'(LQ_DEPTH - 1))
  `LCR_ASSERT(head_in_range, head_q <= LQ_IDX_W'(LQ_DEPTH - 1))
  `LCR_ASSERT(head_valid_unless_empty, valid_i[head_q] == (free_q != LQ_CNT_W'(LQ_DEPTH)))
  `LCR_ASSERT(alloc_fits, $countones(slot_alloc) <= int'(free_q))
  `LCR_ASSERT(alloc_onehot_valid, $onehot(alloc_onehot))
  `LCR_ASSERT(alloc_valid_counts, $countones(alloc_valid) == $countones(slot_alloc))
  `LCR_ASSERT(first_load_lowest, slot_first_load == (slot_load & ~(slot_load - 1'b1)))
  `LCR_ASSERT(commit_fits, LQ_CNT_W'(commit_lq_cnt_i) <= LQ_CNT_W'(LQ_DEPTH) - free_q)
  `LCR_ASSERT(commit_le_width, commit_lq_cnt_i <= COMMIT_CNT_W'(COMMIT_LQ_W))
  `LCR_ASSERT_KNOWN(free_known, free_q)
  `LCR_ASSERT_KNOWN(alloc_idx_known, alloc_idx_q)

  for (genvar s = 0; s < DISPATCH_W; s++) begin : g_assert_slot
    `LCR_ASSERT(alloc_into_free, !slot_alloc[s] || (slot_entry[s] & valid_i) == '0)
    `LCR_ASSERT(alloc_names_slot_entry, !slot_alloc[s] || (slot_entry[s] & ~alloc_o) == '0)
  end

  for (genvar k = 0; k < COMMIT_LQ_W; k++) begin : g_assert_commit
    `LCR_ASSERT(commit_live, !commit_slot[k] || valid_i[commit_pos[k]])
    `LCR_ASSERT(commit_not_killed, !commit_slot[k] || !kill[commit_pos[k]])
  end

  `LCR_COVER(queue_full, free_q == '0)
  `LCR_COVER(tail_wraps, any_alloc && alloc_idx_d[0] < tail && !any_kill)
  `LCR_COVER(commit_four, commit_lq_cnt_i == COMMIT_CNT_W'(COMMIT_LQ_W))
  `LCR_COVER(flush_with_commit, any_kill && commit_lq_cnt_i != '0)
  `LCR_COVER(flush_empties_queue, any_kill && alloc_idx_d[0] == head_q)
  `LCR_COVER(dispatch_in_flush, disp_fire_i && flush_valid_i)

endmodule
