// Store queue with commit tracking, fence completion and the move into the committed store buffer.
module lcr_sq
  import lcr_pkg::*;
(
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // FLUSH AND ROB HEAD
    input  logic                    flush_valid_i,
    input  rob_idx_t                flush_rob_idx_i,
    input  rob_idx_t                rob_head_i,
    output logic     [SQ_DEPTH-1:0] sq_kill_o,

    // DISPATCH
    input  lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input  logic                       disp_fire_i,
    output logic      [DISPATCH_W-1:0] sq_alloc_valid_o,   // k-th entry allocated this cycle
    output sq_idx_t   [DISPATCH_W-1:0] sq_alloc_idx_o,
    output sq_idx_t   [DISPATCH_W-1:0] sq_tail_at_slot_o,
    output logic      [  SQ_CNT_W-1:0] sq_free_o,

    // STATIC INFO FOR S0
    input  sq_idx_t   info_idx_i,
    output lcr_op_e   info_op_o,
    output lcr_size_e info_size_o,
    output rob_idx_t  info_rob_idx_o,
    output lcr_amo_e  info_amo_o,
    output logic      info_aq_o,
    output logic      info_rl_o,

    // ADDRESS WRITE FROM S2
    input logic      addr_wr_valid_i,
    input sq_idx_t   addr_wr_idx_i,
    input pa_t       addr_wr_pa_i,
    input lcr_size_e addr_wr_size_i,
    input logic      addr_wr_fault_i,
    input logic      addr_wr_io_i,
    input logic      addr_wr_split_i,  // low half of a line-crossing store, the high half follows
    input logic      addr_wr_high_i,   // high half: its PA and fault only

    // STORE DATA
    input  logic           std_issue_valid_i,
    output logic           std_issue_ready_o,
    input  lcr_std_issue_t std_issue_i,

    // STORE COMPLETION
    output logic         [1:0] st_done_valid_o,
    output lcr_st_done_t [1:0] st_done_o,

    // COMMIT
    input  logic     [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    output logic                                 sq_head_uncommitted_valid_o,
    output sq_idx_t                              sq_head_uncommitted_idx_o,
    output rob_idx_t                             sq_head_uncommitted_rob_idx_o,
    output logic                                 sq_head_uncommitted_addr_done_o,

    // ATOMIC AT THE OLDEST UNCOMMITTED ENTRY
    output logic      atomic_valid_o,       // not yet done
    output lcr_op_e   atomic_op_o,
    output lcr_amo_e  atomic_amo_o,
    output lcr_size_e atomic_size_o,
    output pa_t       atomic_pa_o,
    output logic      atomic_fault_o,
    output logic      atomic_data_valid_o,
    output xword_t    atomic_data_o,
    output logic      atomic_poison_o,
    input  logic      atomic_done_i,

    // FORWARDING SEARCH (L2)
    input lcr_fwd_req_t [LD_PIPES-1:0] fwd_req_i,
    output lcr_fwd_rsp_t [LD_PIPES-1:0] fwd_rsp_o,
    output xword_t [LD_PIPES-1:0] fwd_data_o,  // L3, forwarded bytes of the search of the cycle before
    input logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_i,  // vector window bytes
    output logic [LD_PIPES-1:0] fwd_grp_overlap_o,

    // FENCES
    output logic         op_done_valid_o,
    output lcr_op_done_t op_done_o,
    output logic         fence_block_valid_o,
    output rob_idx_t     fence_block_rob_o,
    output logic         stores_drained_o,

    // WAKE EVENTS
    output logic    wake_sq_data_valid_o,
    output sq_idx_t wake_sq_data_idx_o,
    output logic    wake_sq_leave_valid_o,
    output sq_idx_t wake_sq_leave_idx_o,
    output logic    wake_fence_done_o,

    // MOVE INTO THE CSB
    input  logic                        csb_empty_i,
    output logic                        csb_wr_valid_o,
    input  logic                        csb_wr_ready_i,
    output logic                        csb_wr_barrier_o,
    output logic      [LINE_ADDR_W-1:0] csb_wr_line_o,
    output logic      [ LINE_BYTES-1:0] csb_wr_mask_o,
    output csb_word_t                   csb_wr_word_o,     // byte k feeds every line byte k mod 32
    output logic                        csb_wr_poison_o,
    output logic                        csb_wr_after_o,    // high half, drains after the low half

    // UNCACHED STORE
    output logic      io_st_valid_o,      // oldest uncommitted store, at the ROB head
    input  logic      io_st_ready_i,      // its put is answered
    input  logic      io_st_denied_i,
    output logic      io_st_ack_o,        // answer taken, reported on st_done port 1
    output rob_idx_t  io_st_rob_idx_o,
    output logic      io_denied_valid_o,  // to the fault tracker
    output sq_idx_t   io_denied_idx_o,
    output pa_t       io_st_pa_o,
    output lcr_size_e io_st_size_o,
    output xword_t    io_st_data_o,
    output logic      io_st_poison_o
);

  `include "lcr_assert.svh"

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // Index plus a small count, modulo the depth
  function automatic sq_idx_t idx_add(sq_idx_t idx, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, idx} + (SQ_IDX_W + 1)'(count);
    return (sum >= (SQ_IDX_W + 1)'(SQ_DEPTH)) ? SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(SQ_DEPTH)) :
        SQ_IDX_W'(sum);
  endfunction

  // Entries from b up to a
  function automatic logic [SQ_CNT_W-1:0] idx_distance(sq_idx_t a, sq_idx_t b);
    return (a >= b) ? SQ_CNT_W'(a - b) : SQ_CNT_W'(SQ_DEPTH - 32'(b) + 32'(a));
  endfunction

  function automatic sq_idx_t encode(entry_vec_t onehot);
    sq_idx_t idx;
    idx = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      idx = idx | ({SQ_IDX_W{onehot[e]}} & SQ_IDX_W'(e));
    end
    return idx;
  endfunction

  // Oldest (lowest index) set bit, as a one-hot vector
  function automatic entry_vec_t lowest(entry_vec_t bits);
    entry_vec_t below;
    below = bits;
    for (int step = 1; step < SQ_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  // Fence classes, from the dispatch slot
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fence fields of the slot are read.
  function automatic logic fence_barrier(lcr_disp_t slot);
    return slot.op == OP_FENCE &&
        (slot.fence_tso || (slot.fence_pred[FENCE_W_BIT] && slot.fence_succ[FENCE_W_BIT]));
  endfunction

  function automatic logic fence_drain_wait(lcr_disp_t slot);
    return slot.op == OP_FENCE && (slot.fence_i ||
        (!slot.fence_tso && slot.fence_pred[FENCE_W_BIT] && slot.fence_succ[FENCE_R_BIT]));
  endfunction

  // An atomic with aq holds younger loads as a fence with successor R does.
  function automatic logic fence_load_block(lcr_disp_t slot);
    return (slot.op == OP_FENCE && (slot.fence_tso || slot.fence_succ[FENCE_R_BIT])) ||
        (slot.op inside {OP_LR, OP_SC, OP_AMO} && slot.aq);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRY STATE
  entry_vec_t valid_q, valid_d;
  entry_vec_t committed_q, committed_d;
  entry_vec_t addr_valid_q, addr_valid_d;
  entry_vec_t data_valid_q, data_valid_d;
  entry_vec_t fence_done_q, fence_done_d;  // fence or atomic completed at the ROB head
  entry_vec_t split_wait_q, split_wait_d;  // low half written, high half not yet
  entry_vec_t high_valid_q, high_valid_d;  // high half of a split store written
  logic high_moved_q;  // the head entry's low half has entered the CSB
  logic high_moved_d;

  // Static fields, written at dispatch
  lcr_op_e [SQ_DEPTH-1:0] op_q;
  lcr_size_e [SQ_DEPTH-1:0] size_q;
  rob_idx_t [SQ_DEPTH-1:0] rob_q;
  lcr_amo_e [SQ_DEPTH-1:0] amo_q;
  entry_vec_t aq_q;
  entry_vec_t rl_q;
  entry_vec_t is_store_q;  // plain scalar store
  entry_vec_t writes_q;  // store, SC or AMO
  entry_vec_t barrier_q;  // fence that enters the CSB as a barrier
  entry_vec_t drain_wait_q;  // fence that waits for older stores to drain
  entry_vec_t load_block_q;  // fence that holds younger loads

  // Address fields, written from S2
  logic [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line_q;
  logic [SQ_DEPTH-1:0][LINE_OFF_W-1:0] offset_q;
  logic [SQ_DEPTH-1:0][LINE_BYTES-1:0] mask_q;
  entry_vec_t fault_q;
  entry_vec_t io_q;
  logic [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line_q;
  logic [SQ_DEPTH-1:0][XLEN/8-1:0] high_mask_q;  // bytes 0 to 7 of the high line

  // Data fields
  xword_t [SQ_DEPTH-1:0] data_q;
  entry_vec_t poison_q;

  // Pointers
  sq_idx_t head_q, head_d;
  entry_vec_t
      above_head_q, above_head_d;  // entries at or above the head, for the forwarding searches
  sq_idx_t tail_q, tail_d;
  sq_idx_t commit_q, commit_d;  // oldest uncommitted entry
  sq_idx_t commit_next_q;
  logic [SQ_CNT_W-1:0] count_q, count_d;
  logic [SQ_CNT_W-1:0] free_q;
  sq_idx_t [DISPATCH_W-1:0] alloc_idx_q;

  // DISPATCH SLOTS
  logic [DISPATCH_W-1:0] slot_sq;
  logic [DISPATCH_W-1:0][1:0] slot_rank;
  logic [2:0] alloc_count;
  logic disp_take;

  always_comb begin
    alloc_count = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_sq[k] = disp_i[k].valid && disp_i[k].op != OP_LOAD && disp_i[k].op != OP_VLOAD;
      slot_rank[k] = alloc_count[1:0];
      sq_tail_at_slot_o[k] = alloc_idx_q[alloc_count[1:0]];
      alloc_count = alloc_count + 3'(slot_sq[k]);
    end
  end

  assign disp_take = disp_fire_i && !flush_valid_i;

  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      sq_alloc_valid_o[k] = disp_take && 3'(k) < alloc_count;
    end
  end

  // The entries at tail+r are decoded from the registered indices, and each SQ slot takes the decoded
  // entry of its rank, so no index compare waits for the slot kinds. The fields of a dispatched op are
  // written into the free entry its slot names, whether or not the group is taken, so acceptance and
  // the flush reach only the state bits. A free entry's fields are never read.
  logic [DISPATCH_W-1:0][SQ_DEPTH-1:0] rank_entry;
  logic [DISPATCH_W-1:0][SQ_DEPTH-1:0] slot_entry;
  entry_vec_t named;
  entry_vec_t alloc;
  lcr_disp_t [SQ_DEPTH-1:0] named_disp;

  always_comb begin
    for (int r = 0; r < DISPATCH_W; r++) begin
      for (int e = 0; e < SQ_DEPTH; e++) begin
        rank_entry[r][e] = alloc_idx_q[r] == SQ_IDX_W'(e);
      end
    end
    named = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_entry[k] = slot_sq[k] ? rank_entry[slot_rank[k]] : '0;
      named = named | slot_entry[k];
    end
    alloc = disp_take ? named : '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      named_disp[e] = '0;
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (slot_entry[k][e]) begin
          named_disp[e] = named_disp[e] | disp_i[k];
        end
      end
    end
  end

  // COMMIT MARKING
  entry_vec_t commit_now;

  always_comb begin
    commit_now = '0;
    if (commit_sq_cnt_i != '0) begin
      commit_now[commit_q] = 1'b1;
    end
    if (commit_sq_cnt_i == 2'd2) begin
      commit_now[commit_next_q] = 1'b1;
    end
  end

  // FLUSH
  // Committed entries keep their old ROB indices, which the ROB may already reuse, so they are never compared.
  entry_vec_t kill;
  entry_vec_t kill_start;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      kill[e] = flush_valid_i && valid_q[e] && !committed_q[e] && !commit_now[e] &&
          rob_at_or_younger(rob_q[e], flush_rob_idx_i, rob_head_i);
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      kill_start[e] = kill[e] && !kill[(e+SQ_DEPTH-1)%SQ_DEPTH];
    end
  end

  assign sq_kill_o = kill;

  // Killed entries are the young end of the uncommitted run, so the new tail is where that run starts.
  sq_idx_t rollback_tail;

  assign rollback_tail = |kill_start ? encode(kill_start) : commit_q;

  // READ VIEW
  // Entries read by index are padded with zero slots to a power of two, so an index past the last entry
  // reads zero in simulation and in the netlist alike.
  localparam int unsigned SQ_SLOTS = 1 << SQ_IDX_W;

  typedef struct packed {
    logic valid;
    logic committed;
    logic addr_valid;
    logic data_valid;
    logic fence_done;
    logic kill;
    lcr_op_e op;
    lcr_size_e size;
    rob_idx_t rob;
    lcr_amo_e amo;
    logic aq;
    logic rl;
    logic is_store;
    logic io;
    logic barrier;
    logic drain_wait;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_OFF_W-1:0] offset;
    logic [LINE_BYTES-1:0] mask;
    logic fault;
    xword_t data;
    logic poison;
    logic split_wait;
    logic high_valid;
    logic [LINE_ADDR_W-1:0] high_line;
    logic [XLEN/8-1:0] high_mask;
  } entry_view_t;

  entry_view_t [SQ_SLOTS-1:0] view;

  always_comb begin
    for (int e = SQ_DEPTH; e < SQ_SLOTS; e++) begin
      view[e] = '0;
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      view[e].valid      = valid_q[e];
      view[e].committed  = committed_q[e];
      view[e].addr_valid = addr_valid_q[e];
      view[e].data_valid = data_valid_q[e];
      view[e].fence_done = fence_done_q[e];
      view[e].kill       = kill[e];
      view[e].op         = op_q[e];
      view[e].size       = size_q[e];
      view[e].rob        = rob_q[e];
      view[e].amo        = amo_q[e];
      view[e].aq         = aq_q[e];
      view[e].rl         = rl_q[e];
      view[e].is_store   = is_store_q[e];
      view[e].io         = io_q[e];
      view[e].barrier    = barrier_q[e];
      view[e].drain_wait = drain_wait_q[e];
      view[e].line       = line_q[e];
      view[e].offset     = offset_q[e];
      view[e].mask       = mask_q[e];
      view[e].fault      = fault_q[e];
      view[e].data       = data_q[e];
      view[e].poison     = poison_q[e];
      view[e].split_wait = split_wait_q[e];
      view[e].high_valid = high_valid_q[e];
      view[e].high_line  = high_line_q[e];
      view[e].high_mask  = high_mask_q[e];
    end
  end

  // ADDRESS AND DATA WRITES
  logic addr_wr;
  logic data_wr;
  sq_idx_t data_idx;

  assign data_idx = std_issue_i.sq_idx;
  assign addr_wr  = addr_wr_valid_i && !view[addr_wr_idx_i].kill;
  assign data_wr  = std_issue_valid_i && std_issue_ready_o && !view[data_idx].kill;

  logic [XLEN/8-1:0] addr_wr_bytes;
  logic [LINE_BYTES-1:0] addr_wr_mask;

  always_comb begin
    case (addr_wr_size_i)
      SIZE_B:  addr_wr_bytes = 8'h01;
      SIZE_H:  addr_wr_bytes = 8'h03;
      SIZE_W:  addr_wr_bytes = 8'h0f;
      default: addr_wr_bytes = 8'hff;
    endcase
  end

  assign addr_wr_mask = LINE_BYTES'(addr_wr_bytes) << addr_wr_pa_i[LINE_OFF_W-1:0];

  // The high half holds the bytes that run past the end of the low half's line.
  logic addr_wr_low;
  logic [XLEN/8-1:0] entry_bytes;
  // The low byte lanes belong to the low half.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*XLEN/8-1:0] addr_wr_spill;
  /* verilator lint_on UNUSEDSIGNAL */

  assign addr_wr_low = addr_wr && !addr_wr_high_i;

  // Field writes leave the flush out, so the flush compare and the 48-entry read of its result stay off
  // the field enables. A killed entry is free from the next cycle and its fields are written again at
  // its next allocation. Its state bits take the entry's own kill.
  logic field_addr_low;
  logic field_addr_high;
  logic field_data;

  assign field_addr_low  = addr_wr_valid_i && !addr_wr_high_i;
  assign field_addr_high = addr_wr_valid_i && addr_wr_high_i;
  assign field_data      = std_issue_valid_i && std_issue_ready_o;

  always_comb begin
    case (view[addr_wr_idx_i].size)
      SIZE_B:  entry_bytes = 8'h01;
      SIZE_H:  entry_bytes = 8'h03;
      SIZE_W:  entry_bytes = 8'h0f;
      default: entry_bytes = 8'hff;
    endcase
  end

  assign addr_wr_spill = (2 * XLEN / 8)'(entry_bytes) << view[addr_wr_idx_i].offset[2:0];

  // HEAD ENTRY
  logic head_ready;  // committed entry at the head
  logic head_store;
  logic head_io;
  logic head_barrier;
  logic head_leave;
  xword_t head_data;
  logic [2:0] head_rotate;
  xword_t head_word;

  logic head_split;
  logic head_high;  // the high half of the head entry is moving

  // HEAD COPY
  // The move reads the head entry's readiness, line, bytes and data from copies loaded a cycle ahead, so the
  // CSB's line compare and entry pick start at flops instead of behind the 48-entry read.
  sq_idx_t head_next_q;  // head + 1
  logic head_ready_q, head_ready_d;
  logic [LINE_ADDR_W-1:0] head_line_q, head_line_d;
  logic [LINE_ADDR_W-1:0] head_high_line_q, head_high_line_d;
  logic [LINE_BYTES-1:0] head_mask_q, head_mask_d;
  logic [XLEN/8-1:0] head_high_mask_q, head_high_mask_d;
  xword_t head_data_q, head_data_d;
  logic [2:0] head_rotate_q, head_rotate_d;
  logic head_poison_q, head_poison_d;

  logic [SQ_SLOTS-1:0] commit_now_slot;
  logic head_stay_addr_low;
  logic head_stay_addr_high;
  logic head_stay_data;
  logic head_next_addr_low;
  logic head_next_addr_high;
  logic head_next_data;

  assign commit_now_slot     = SQ_SLOTS'(commit_now);
  assign head_stay_addr_low  = field_addr_low && addr_wr_idx_i == head_q;
  assign head_stay_addr_high = field_addr_high && addr_wr_idx_i == head_q;
  assign head_stay_data      = field_data && data_idx == head_q;
  assign head_next_addr_low  = field_addr_low && addr_wr_idx_i == head_next_q;
  assign head_next_addr_high = field_addr_high && addr_wr_idx_i == head_next_q;
  assign head_next_data      = field_data && data_idx == head_next_q;

  // Stay: the copies with this cycle's writes to the head entry. Leave: the next entry with its writes.
  always_comb begin
    if (head_leave) begin
      head_ready_d = view[head_next_q].valid && (view[head_next_q].committed || commit_now_slot[head_next_q]);
      head_line_d = view[head_next_q].line;
      head_mask_d = view[head_next_q].mask;
      head_rotate_d = view[head_next_q].offset[2:0];
      head_high_line_d = view[head_next_q].high_line;
      head_high_mask_d = view[head_next_q].high_mask;
      head_data_d = view[head_next_q].data;
      head_poison_d = view[head_next_q].poison;
    end else begin
      head_ready_d     = view[head_q].valid && (view[head_q].committed || commit_now_slot[head_q]);
      head_line_d      = head_line_q;
      head_mask_d      = head_mask_q;
      head_rotate_d    = head_rotate_q;
      head_high_line_d = head_high_line_q;
      head_high_mask_d = head_high_mask_q;
      head_data_d      = head_data_q;
      head_poison_d    = head_poison_q;
    end

    if (head_leave ? head_next_addr_low : head_stay_addr_low) begin
      head_line_d   = addr_wr_pa_i[PA_W-1:LINE_OFF_W];
      head_mask_d   = addr_wr_mask;
      head_rotate_d = addr_wr_pa_i[2:0];
    end
    if (head_leave ? head_next_addr_high : head_stay_addr_high) begin
      head_high_line_d = addr_wr_pa_i[PA_W-1:LINE_OFF_W];
      head_high_mask_d = addr_wr_spill[2*XLEN/8-1:XLEN/8];
    end
    if (head_leave ? head_next_data : head_stay_data) begin
      head_data_d   = std_issue_i.data;
      head_poison_d = std_issue_i.poison;
    end
  end

  // The searches take the head as a mask, so that the head pointer does not fan out into 48 compares on
  // their path. A leaving head clears its own bit, and the step from the last entry sets every bit.
  always_comb begin
    above_head_d = above_head_q;
    if (head_leave) begin
      above_head_d = head_q == SQ_IDX_W'(SQ_DEPTH - 1) ? '1 : above_head_q & ~(entry_vec_t'(1) << head_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_next_q  <= SQ_IDX_W'(1);
      head_ready_q <= 1'b0;
      above_head_q <= '1;
    end else begin
      head_next_q  <= idx_add(head_d, 3'd1);
      head_ready_q <= head_ready_d;
      above_head_q <= above_head_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_line_q      <= head_line_d;
    head_mask_q      <= head_mask_d;
    head_rotate_q    <= head_rotate_d;
    head_high_line_q <= head_high_line_d;
    head_high_mask_q <= head_high_mask_d;
    head_data_q      <= head_data_d;
    head_poison_q    <= head_poison_d;
  end

  // KIND COPIES
  // The head entry's kind bits are copied the same way. They are set at dispatch and by the address
  // writes, which all come before the entry commits, so a copy read from the entry a cycle ahead is
  // exact whenever the head is ready, and every use is gated by that. The I/O bit is written for
  // stores only and is read only for them.
  logic head_store_q;
  logic head_io_q;
  logic head_barrier_q;
  logic head_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_store_q   <= 1'b0;
      head_io_q      <= 1'b0;
      head_barrier_q <= 1'b0;
      head_split_q   <= 1'b0;
    end else begin
      head_store_q   <= head_leave ? view[head_next_q].is_store : view[head_q].is_store;
      head_io_q      <= head_leave ? view[head_next_q].io : view[head_q].io;
      head_barrier_q <= head_leave ? view[head_next_q].barrier : view[head_q].barrier;
      head_split_q   <= head_leave ? view[head_next_q].high_valid : view[head_q].high_valid;
    end
  end

  assign head_ready   = head_ready_q;
  assign head_split   = head_split_q;
  assign head_high    = head_split && high_moved_q;
  assign head_store   = head_store_q;
  assign head_io      = head_io_q;
  assign head_barrier = head_barrier_q;
  assign head_data    = head_data_q;
  assign head_rotate  = head_rotate_q;

  // Rotate the store bytes onto their lanes within an 8-byte word, so the CSB can place them by mask alone.
  always_comb begin
    for (int lane = 0; lane < XLEN / 8; lane++) begin
      logic [2:0] source;
      source = 3'(lane) - head_rotate;
      head_word[8*lane+:8] = head_data[8*source+:8];
    end
  end

  assign csb_wr_valid_o = head_ready && ((head_store && !head_io) || head_barrier);
  assign csb_wr_barrier_o = head_barrier;
  assign csb_wr_line_o = head_high ? head_high_line_q : head_line_q;
  assign csb_wr_mask_o    = !head_store ? '0 :
      (head_high ? LINE_BYTES'(head_high_mask_q) : head_mask_q);
  assign csb_wr_word_o = {(CSB_WR_BYTES / (XLEN / 8)) {head_word}};
  assign csb_wr_poison_o = head_poison_q;
  assign csb_wr_after_o = head_high;

  // UNCACHED STORE
  // An uncached store is performed at the ROB head before it commits, once every older store has left
  // the SQ and the CSB, so that a denied put can trap. The answer takes st_done port 1 in a cycle
  // without a data write.
  logic io_sent_q;  // the store at the commit pointer has been answered
  logic io_take;

  assign io_st_valid_o = view[commit_q].valid && !view[commit_q].committed && view[commit_q].is_store &&
      view[commit_q].io && view[commit_q].addr_valid && view[commit_q].data_valid &&
      !view[commit_q].fault && view[commit_q].rob == rob_head_i && !head_ready && csb_empty_i &&
      !io_sent_q;
  assign io_st_pa_o = {view[commit_q].line, view[commit_q].offset};
  assign io_st_size_o = view[commit_q].size;
  assign io_st_data_o = view[commit_q].data;
  assign io_st_poison_o = view[commit_q].poison;
  assign io_st_rob_idx_o = view[commit_q].rob;
  assign io_take = io_st_ready_i && !data_wr;
  assign io_st_ack_o = io_take;
  assign io_denied_valid_o = io_take && io_st_denied_i;
  assign io_denied_idx_o = commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_sent_q <= 1'b0;
    end else if (commit_sq_cnt_i != '0 || |kill) begin
      io_sent_q <= 1'b0;
    end else if (io_take) begin
      io_sent_q <= 1'b1;
    end
  end

  always_comb begin
    head_leave = 1'b0;
    if (head_ready) begin
      if (csb_wr_valid_o) begin
        head_leave = csb_wr_ready_i && (!head_split || head_high);
      end else begin
        head_leave = 1'b1;
      end
    end
  end

  // FENCE AT THE ROB HEAD
  // Committed entries sit between the head and the commit pointer, so the SQ has one only if the head entry is.
  logic has_committed;
  logic fence_at_head;
  logic fence_finish;

  assign has_committed = head_ready;
  assign fence_at_head = view[commit_q].valid && !view[commit_q].committed && view[commit_q].op == OP_FENCE &&
      !view[commit_q].fence_done && view[commit_q].rob == rob_head_i;
  assign fence_finish = fence_at_head && !view[commit_q].kill &&
      (!view[commit_q].drain_wait || (!has_committed && csb_empty_i));

  // ENTRY CONTROL
  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      valid_d[e] = (valid_q[e] && !kill[e]) || alloc[e];
      committed_d[e] = (committed_q[e] || commit_now[e]) && !alloc[e];
      addr_valid_d[e] = (addr_valid_q[e] ||
          (addr_wr_valid_i && addr_wr_idx_i == SQ_IDX_W'(e) && !kill[e])) && !alloc[e];
      split_wait_d[e] = split_wait_q[e];
      high_valid_d[e] = high_valid_q[e];
      if (addr_wr_idx_i == SQ_IDX_W'(e) && !kill[e]) begin
        if (field_addr_low) begin
          split_wait_d[e] = addr_wr_split_i && !addr_wr_fault_i;
        end
        if (field_addr_high) begin
          split_wait_d[e] = 1'b0;
          high_valid_d[e] = 1'b1;
        end
      end
      if (alloc[e]) begin
        split_wait_d[e] = 1'b0;
        high_valid_d[e] = 1'b0;
      end
      data_valid_d[e] = (data_valid_q[e] || (field_data && data_idx == SQ_IDX_W'(e) && !kill[e])) &&
          !alloc[e];
      fence_done_d[e] = (fence_done_q[e] ||
          ((fence_finish || atomic_done_i) && commit_q == SQ_IDX_W'(e))) && !alloc[e];
    end
    if (head_leave) begin
      valid_d[head_q]     = 1'b0;
      committed_d[head_q] = 1'b0;
    end
    high_moved_d = head_leave ? 1'b0 : (high_moved_q || (head_split && csb_wr_valid_o && csb_wr_ready_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      committed_q  <= '0;
      addr_valid_q <= '0;
      data_valid_q <= '0;
      fence_done_q <= '0;
      split_wait_q <= '0;
      high_valid_q <= '0;
      high_moved_q <= 1'b0;
    end else begin
      valid_q      <= valid_d;
      committed_q  <= committed_d;
      addr_valid_q <= addr_valid_d;
      data_valid_q <= data_valid_d;
      fence_done_q <= fence_done_d;
      split_wait_q <= split_wait_d;
      high_valid_q <= high_valid_d;
      high_moved_q <= high_moved_d;
    end
  end

  // ENTRY FIELDS
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      if (named[e] && !valid_q[e]) begin
        op_q[e]         <= named_disp[e].op;
        size_q[e]       <= named_disp[e].size;
        rob_q[e]        <= named_disp[e].rob_idx;
        amo_q[e]        <= named_disp[e].amo;
        aq_q[e]         <= named_disp[e].aq;
        rl_q[e]         <= named_disp[e].rl;
        is_store_q[e]   <= named_disp[e].op == OP_STORE;
        writes_q[e]     <= named_disp[e].op inside {OP_STORE, OP_SC, OP_AMO};
        barrier_q[e]    <= fence_barrier(named_disp[e]);
        drain_wait_q[e] <= fence_drain_wait(named_disp[e]);
        load_block_q[e] <= fence_load_block(named_disp[e]);
      end
      if (field_addr_low && addr_wr_idx_i == SQ_IDX_W'(e)) begin
        line_q[e]   <= addr_wr_pa_i[PA_W-1:LINE_OFF_W];
        offset_q[e] <= addr_wr_pa_i[LINE_OFF_W-1:0];
        mask_q[e]   <= addr_wr_mask;
        size_q[e]   <= addr_wr_size_i;
        fault_q[e]  <= addr_wr_fault_i;
        io_q[e]     <= addr_wr_io_i;
      end
      if (field_addr_high && addr_wr_idx_i == SQ_IDX_W'(e)) begin
        high_line_q[e] <= addr_wr_pa_i[PA_W-1:LINE_OFF_W];
        high_mask_q[e] <= addr_wr_spill[2*XLEN/8-1:XLEN/8];
        fault_q[e]     <= fault_q[e] || addr_wr_fault_i;
      end
      if (field_data && data_idx == SQ_IDX_W'(e)) begin
        data_q[e]   <= std_issue_i.data;
        poison_q[e] <= std_issue_i.poison;
      end
    end
  end

  // POINTERS AND COUNT
  always_comb begin
    head_d   = head_leave ? idx_add(head_q, 3'd1) : head_q;
    commit_d = idx_add(commit_q, 3'(commit_sq_cnt_i));
    tail_d   = tail_q;
    count_d  = count_q - SQ_CNT_W'(head_leave);
    if (flush_valid_i) begin
      if (|kill) begin
        tail_d  = rollback_tail;
        count_d = idx_distance(rollback_tail, head_d);
      end
    end else if (disp_take) begin
      tail_d  = idx_add(tail_q, alloc_count);
      count_d = count_d + SQ_CNT_W'(alloc_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      commit_q      <= '0;
      commit_next_q <= SQ_IDX_W'(1);
      count_q       <= '0;
      free_q        <= SQ_CNT_W'(SQ_DEPTH);
      for (int k = 0; k < DISPATCH_W; k++) begin
        alloc_idx_q[k] <= SQ_IDX_W'(k);
      end
    end else begin
      head_q        <= head_d;
      tail_q        <= tail_d;
      commit_q      <= commit_d;
      commit_next_q <= idx_add(commit_d, 3'd1);
      count_q       <= count_d;
      free_q        <= SQ_CNT_W'(SQ_DEPTH) - count_d;
      for (int k = 0; k < DISPATCH_W; k++) begin
        alloc_idx_q[k] <= idx_add(tail_d, 3'(k));
      end
    end
  end

  assign sq_alloc_idx_o = alloc_idx_q;
  assign sq_free_o      = free_q;

  // STORE COMPLETION
  // The address side reports when the data is already there, otherwise the data side reports on its arrival.
  logic [1:0] st_done_valid_q;
  lcr_st_done_t [1:0] st_done_q;
  logic std_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_done_valid_q <= '0;
      std_ready_q <= 1'b0;
    end else begin
      st_done_valid_q[0] <= addr_wr && view[addr_wr_idx_i].is_store && !addr_wr_io_i &&
          !(addr_wr_low && addr_wr_split_i && !addr_wr_fault_i) &&
          (view[addr_wr_idx_i].data_valid || (data_wr && data_idx == addr_wr_idx_i));
      st_done_valid_q[1] <= io_take ||
          (data_wr && view[data_idx].is_store && view[data_idx].addr_valid &&
           !view[data_idx].split_wait && !view[data_idx].io);
      std_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    st_done_q[0].rob_idx <= view[addr_wr_idx_i].rob;
    st_done_q[0].fault   <= addr_wr_fault_i;
    st_done_q[1].rob_idx <= io_take ? view[commit_q].rob : view[data_idx].rob;
    st_done_q[1].fault   <= io_take ? io_st_denied_i : view[data_idx].fault;
  end

  assign st_done_valid_o                 = st_done_valid_q;
  assign st_done_o                       = st_done_q;
  assign std_issue_ready_o               = std_ready_q;

  // STATIC INFO READ
  assign info_op_o                       = view[info_idx_i].op;
  assign info_size_o                     = view[info_idx_i].size;
  assign info_rob_idx_o                  = view[info_idx_i].rob;
  assign info_amo_o                      = view[info_idx_i].amo;
  assign info_aq_o                       = view[info_idx_i].aq;
  assign info_rl_o                       = view[info_idx_i].rl;

  // OLDEST UNCOMMITTED ENTRY
  assign sq_head_uncommitted_valid_o     = view[commit_q].valid && !view[commit_q].committed;
  assign sq_head_uncommitted_idx_o       = commit_q;
  assign sq_head_uncommitted_rob_idx_o   = view[commit_q].rob;
  assign sq_head_uncommitted_addr_done_o = view[commit_q].addr_valid && !view[commit_q].split_wait;

  // FORWARDING SEARCH
  entry_vec_t fwd_cand;
  entry_vec_t fwd_ok;
  logic [SQ_DEPTH-1:0][2:0] fwd_offset;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      fwd_cand[e]   = valid_q[e] && addr_valid_q[e] && !fault_q[e] && writes_q[e];
      fwd_ok[e]     = is_store_q[e] && data_valid_q[e];
      fwd_offset[e] = offset_q[e][2:0];
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_fwd
    lcr_sq_fwd u_fwd (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .cand_i  (fwd_cand),
        .fwd_ok_i(fwd_ok),
        .line_i  (line_q),
        .mask_i  (mask_q),
        .high_valid_i(high_valid_q),
        .high_line_i(high_line_q),
        .high_mask_i(high_mask_q),
        .offset_i(fwd_offset),
        .data_i  (data_q),
        .poison_i(poison_q),
        .head_i  (head_q),
        .above_head_i(above_head_q),
        .req_i   (fwd_req_i[p]),
        .rsp_o   (fwd_rsp_o[p]),
        .data_o  (fwd_data_o[p]),
        .grp_mask_i(fwd_grp_mask_i[p]),
        .grp_overlap_o(fwd_grp_overlap_o[p])
    );
  end

  // ATOMIC AT THE ROB HEAD
  assign atomic_valid_o = view[commit_q].valid && !view[commit_q].committed &&
      view[commit_q].op inside {OP_LR, OP_SC, OP_AMO} && !view[commit_q].fence_done;
  assign atomic_op_o = view[commit_q].op;
  assign atomic_amo_o = view[commit_q].amo;
  assign atomic_size_o = view[commit_q].size;
  assign atomic_pa_o = {view[commit_q].line, view[commit_q].offset};
  assign atomic_fault_o = view[commit_q].fault;
  assign atomic_data_valid_o = view[commit_q].data_valid;
  assign atomic_data_o = view[commit_q].data;
  assign atomic_poison_o = view[commit_q].poison;

  // FENCE COMPLETION AND LOAD BLOCK
  // The block is registered, so the fence-done wake is delayed to the cycle in which the block drops.
  entry_vec_t block_fence;
  entry_vec_t block_pick;
  entry_vec_t from_commit;
  logic op_st_done_valid_q;
  rob_idx_t op_done_rob_q;
  logic atomic_done_q;
  logic wake_fence_q;
  logic block_valid_q;
  rob_idx_t block_rob_q;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      block_fence[e] = valid_q[e] && !committed_q[e] && load_block_q[e] && !fence_done_q[e];
      from_commit[e] = SQ_IDX_W'(e) >= commit_q;
    end
    block_pick = |(block_fence & from_commit) ? lowest(block_fence & from_commit) :
        lowest(block_fence & ~from_commit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_st_done_valid_q <= 1'b0;
      atomic_done_q   <= 1'b0;
      wake_fence_q    <= 1'b0;
      block_valid_q   <= 1'b0;
    end else begin
      op_st_done_valid_q <= fence_finish;
      atomic_done_q   <= atomic_done_i;
      wake_fence_q    <= op_st_done_valid_q || atomic_done_q;
      block_valid_q   <= |block_fence;
    end
  end

  always_ff @(posedge clk_i) begin
    op_done_rob_q <= view[commit_q].rob;
    block_rob_q   <= view[encode(block_pick)].rob;
  end

  always_comb begin
    op_done_o         = '0;
    op_done_o.kind    = DONE_FENCE;
    op_done_o.rob_idx = op_done_rob_q;
  end

  assign op_done_valid_o     = op_st_done_valid_q;
  assign fence_block_valid_o = block_valid_q;
  assign fence_block_rob_o   = block_rob_q;
  assign wake_fence_done_o   = wake_fence_q;
  assign stores_drained_o    = !has_committed && csb_empty_i && commit_sq_cnt_i == '0;

  // WAKE EVENTS
  logic data_wake_q;
  sq_idx_t data_wake_idx_q;
  logic leave_wake_q;
  sq_idx_t leave_wake_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wake_q  <= 1'b0;
      leave_wake_q <= 1'b0;
    end else begin
      data_wake_q  <= data_wr;
      leave_wake_q <= head_leave;
    end
  end

  always_ff @(posedge clk_i) begin
    data_wake_idx_q  <= data_idx;
    leave_wake_idx_q <= head_q;
  end

  assign wake_sq_data_valid_o  = data_wake_q;
  assign wake_sq_data_idx_o    = data_wake_idx_q;
  assign wake_sq_leave_valid_o = leave_wake_q;
  assign wake_sq_leave_idx_o   = leave_wake_idx_q;

  // ASSERTIONS
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state bits of the written entries are checked.
  entry_view_t addr_entry;
  entry_view_t data_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign addr_entry = view[addr_wr_idx_i];
  assign data_entry = view[data_idx];

  `LCR_ASSERT(SqPointersInRange,
              32'(head_q) < SQ_DEPTH && 32'(tail_q) < SQ_DEPTH && 32'(commit_q) < SQ_DEPTH)
  `LCR_ASSERT(SqNoOverflow, disp_take |-> 32'(alloc_count) <= 32'(free_q))
  `LCR_ASSERT(SqCountMatches, count_q == SQ_CNT_W'($countones(valid_q)))
  `LCR_ASSERT(SqCommitFirst,
              commit_sq_cnt_i != '0 |-> view[commit_q].valid && !view[commit_q].committed)
  `LCR_ASSERT(
      SqCommitSecond,
      commit_sq_cnt_i == 2'd2 |-> view[commit_next_q].valid && !view[commit_next_q].committed)
  `LCR_ASSERT(SqCommitCount, commit_sq_cnt_i <= 2'd2)
  `LCR_ASSERT(
      SqAddrWrLive,
      addr_wr_valid_i |-> addr_entry.valid && !addr_entry.committed && (addr_wr_high_i ? addr_entry.split_wait : !addr_entry.addr_valid))
  `LCR_ASSERT(
      SqDataWrLive,
      std_issue_valid_i && std_issue_ready_o |-> data_entry.valid && !data_entry.committed && !data_entry.data_valid)
  `LCR_ASSERT(
      SqCommittedStoreComplete,
      head_ready && head_store |-> view[head_q].addr_valid && view[head_q].data_valid && !view[head_q].fault)
  `LCR_ASSERT(SqSplitNotCommitted, head_ready |-> !view[head_q].split_wait)
  `LCR_ASSERT(SqHeadReadyCopy, head_ready_q == (valid_q[head_q] && committed_q[head_q]))
  `LCR_ASSERT(SqHeadNextCopy, head_next_q == idx_add(head_q, 3'd1))
  `LCR_ASSERT(
      SqHeadKindCopy,
      head_ready_q |-> head_store_q == view[head_q].is_store && head_barrier_q == view[head_q].barrier && head_split_q == view[head_q].high_valid && (!head_store_q || head_io_q == view[head_q].io))
`ifndef LCR_SYNTHESIS
  logic head_copy_low_ok;
  logic head_copy_high_ok;

  assign head_copy_low_ok = head_line_q == line_q[head_q] && head_mask_q == mask_q[head_q] &&
      head_rotate_q == offset_q[head_q][2:0] && head_data_q == data_q[head_q] &&
      head_poison_q == poison_q[head_q];
  assign head_copy_high_ok = head_high_line_q == high_line_q[head_q] &&
      head_high_mask_q == high_mask_q[head_q];

  `LCR_ASSERT(SqHeadCopy, head_ready_q && is_store_q[head_q] |-> head_copy_low_ok)
  `LCR_ASSERT(SqHeadHighCopy,
              head_ready_q && is_store_q[head_q] && high_valid_q[head_q] |-> head_copy_high_ok)
`endif
  `LCR_COVER(SqSplitMove, head_ready && head_high && csb_wr_valid_o && csb_wr_ready_i)
  `LCR_COVER(SqSplitForward, |fwd_rsp_o[0].mask && |(high_valid_q & valid_q))
  `LCR_ASSERT(SqStdReadyStays, $past(std_issue_ready_o) |-> std_issue_ready_o)
  `LCR_ASSERT_HANDSHAKE(SqCsbWr, csb_wr_valid_o, csb_wr_ready_i, {csb_wr_barrier_o, csb_wr_line_o,
                                                                  csb_wr_mask_o, csb_wr_word_o,
                                                                  csb_wr_poison_o})
  // The offer stands until its answer is taken, unless a flush kills the store before its grant.
  `LCR_ASSERT(SqIoStHeld, io_st_valid_o && !io_take && !flush_valid_i |=> io_st_valid_o && $stable
                          ({io_st_pa_o, io_st_size_o, io_st_data_o, io_st_poison_o}))
  `LCR_ASSERT(SqIoAnswerOffered, io_st_ready_i |-> io_st_valid_o)
  `LCR_COVER(SqIoAnswerWaits, io_st_ready_i && data_wr)
  `LCR_ASSERT_KNOWN(SqKnownCtrl, {csb_wr_valid_o, io_st_valid_o, st_done_valid_o, op_done_valid_o,
                                  fence_block_valid_o, stores_drained_o, sq_free_o,
                                  sq_head_uncommitted_valid_o})

  `LCR_COVER(SqFlushAfterCommit, flush_valid_i && |kill && has_committed)
  `LCR_COVER(SqRollbackToCommit, flush_valid_i && |kill && !(|kill_start))
  `LCR_COVER(SqCommitTwo, commit_sq_cnt_i == 2'd2)
  `LCR_COVER(SqBarrierMove, head_leave && head_barrier)
  `LCR_COVER(SqFenceWaitsDrain, fence_at_head && view[commit_q].drain_wait && !fence_finish)
  `LCR_COVER(SqDoneBothPorts, &st_done_valid_o)
  `LCR_COVER(SqFwdData, fwd_req_i[0].valid && |fwd_rsp_o[0].mask)
  `LCR_COVER(SqFwdReplay, fwd_req_i[0].valid && fwd_rsp_o[0].replay)
  `LCR_COVER(SqFull, count_q == SQ_CNT_W'(SQ_DEPTH))
  `LCR_ASSERT(SqAtomicDoneAtHead, atomic_done_i |-> atomic_valid_o)
  `LCR_COVER(SqAtomicHoldsLoads, block_valid_q && view[commit_q].op inside {OP_LR, OP_SC, OP_AMO})

endmodule
