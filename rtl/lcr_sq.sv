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
    output lcr_fwd_rsp_t [LD_PIPES-1:0] fwd_rsp_o,  // L3, registered answer of the search made in L2
    output xword_t [LD_PIPES-1:0] fwd_data_o,  // L3, forwarded bytes of the search of the cycle before
    input logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_i,  // vector window bytes
    output logic [LD_PIPES-1:0] fwd_grp_overlap_o,  // L3, registered as fwd_rsp_o

    // FENCES
    output logic         op_done_valid_o,
    output lcr_op_done_t op_done_o,
    output logic         fence_block_valid_o,
    output rob_idx_t     fence_block_rob_o,
    output logic         stores_drained_o,
    output logic         sq_committed_o,       // the head entry is committed, from a flop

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
  logic [SQ_DEPTH-1:0][2:0] rotate;  // PA[2:0] of each store

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      rotate[e] = offset_q[e][2:0];
    end
  end

  // RING
  entry_vec_t kill;
  entry_vec_t commit_now;
  entry_vec_t named;
  entry_vec_t alloc;
  logic [DISPATCH_W-1:0][SQ_DEPTH-1:0] slot_entry;
  sq_idx_t commit_q;
  sq_idx_t head_q;
  sq_idx_t head_d;
  logic head_leave;
  logic has_committed;  // committed entry at the head
  entry_vec_t above_head_q;

  lcr_sq_ring u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_valid_i  (flush_valid_i),
      .flush_rob_idx_i(flush_rob_idx_i),
      .rob_head_i     (rob_head_i),
      .kill_o         (kill),
      .disp_i         (disp_i),
      .disp_fire_i    (disp_fire_i),
      .alloc_valid_o  (sq_alloc_valid_o),
      .alloc_idx_o    (sq_alloc_idx_o),
      .tail_at_slot_o (sq_tail_at_slot_o),
      .free_o         (sq_free_o),
      .slot_entry_o   (slot_entry),
      .named_o        (named),
      .alloc_o        (alloc),
      .valid_i        (valid_q),
      .committed_i    (committed_q),
      .rob_i          (rob_q),
      .commit_sq_cnt_i(commit_sq_cnt_i),
      .commit_now_o   (commit_now),
      .commit_o       (commit_q),
      .head_leave_i   (head_leave),
      .new_head_i     (head_d)
  );

  assign sq_kill_o = kill;

  // The fields of a dispatched op are written into the free entry its slot names, whether or not the
  // group is taken, so acceptance and the flush reach only the state bits. A free entry's fields are
  // never read.
  lcr_disp_t [SQ_DEPTH-1:0] named_disp;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      named_disp[e] = '0;
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (slot_entry[k][e]) begin
          named_disp[e] = named_disp[e] | disp_i[k];
        end
      end
    end
  end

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
    logic drain_wait;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_OFF_W-1:0] offset;
    logic fault;
    xword_t data;
    logic poison;
    logic split_wait;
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
      view[e].drain_wait = drain_wait_q[e];
      view[e].line       = line_q[e];
      view[e].offset     = offset_q[e];
      view[e].fault      = fault_q[e];
      view[e].data       = data_q[e];
      view[e].poison     = poison_q[e];
      view[e].split_wait = split_wait_q[e];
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

  // MOVE INTO THE CSB
  lcr_sq_move u_move (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .valid_i              (valid_q),
      .committed_i          (committed_q),
      .commit_now_i         (commit_now),
      .is_store_i           (is_store_q),
      .io_i                 (io_q),
      .barrier_i            (barrier_q),
      .high_valid_i         (high_valid_q),
      .line_i               (line_q),
      .mask_i               (mask_q),
      .rotate_i             (rotate),
      .high_line_i          (high_line_q),
      .high_mask_i          (high_mask_q),
      .data_i               (data_q),
      .poison_i             (poison_q),
      .addr_wr_low_i        (field_addr_low),
      .addr_wr_high_i       (field_addr_high),
      .addr_wr_idx_i        (addr_wr_idx_i),
      .addr_wr_line_i       (addr_wr_pa_i[PA_W-1:LINE_OFF_W]),
      .addr_wr_rotate_i     (addr_wr_pa_i[2:0]),
      .addr_wr_mask_i       (addr_wr_mask),
      .addr_wr_high_mask_i  (addr_wr_spill[2*XLEN/8-1:XLEN/8]),
      .data_wr_i            (field_data),
      .data_wr_idx_i        (data_idx),
      .data_wr_data_i       (std_issue_i.data),
      .data_wr_poison_i     (std_issue_i.poison),
      .head_o               (head_q),
      .new_head_o           (head_d),
      .head_leave_o         (head_leave),
      .head_ready_o         (has_committed),
      .above_head_o         (above_head_q),
      .csb_wr_valid_o       (csb_wr_valid_o),
      .csb_wr_ready_i       (csb_wr_ready_i),
      .csb_wr_barrier_o     (csb_wr_barrier_o),
      .csb_wr_line_o        (csb_wr_line_o),
      .csb_wr_mask_o        (csb_wr_mask_o),
      .csb_wr_word_o        (csb_wr_word_o),
      .csb_wr_poison_o      (csb_wr_poison_o),
      .csb_wr_after_o       (csb_wr_after_o),
      .wake_sq_leave_valid_o(wake_sq_leave_valid_o),
      .wake_sq_leave_idx_o  (wake_sq_leave_idx_o)
  );

  // ROB HEAD OPERATIONS
  logic fence_finish;
  logic io_take;

  lcr_sq_commit u_commit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rob_head_i         (rob_head_i),
      .commit_sq_cnt_i    (commit_sq_cnt_i),
      .data_wr_i          (data_wr),
      .has_committed_i    (has_committed),
      .csb_empty_i        (csb_empty_i),
      .commit_i           (commit_q),
      .valid_i            (view[commit_q].valid),
      .committed_i        (view[commit_q].committed),
      .kill_i             (view[commit_q].kill),
      .op_i               (view[commit_q].op),
      .amo_i              (view[commit_q].amo),
      .size_i             (view[commit_q].size),
      .rob_i              (view[commit_q].rob),
      .is_store_i         (view[commit_q].is_store),
      .io_i               (view[commit_q].io),
      .drain_wait_i       (view[commit_q].drain_wait),
      .fence_done_i       (view[commit_q].fence_done),
      .addr_valid_i       (view[commit_q].addr_valid),
      .fault_i            (view[commit_q].fault),
      .line_i             (view[commit_q].line),
      .offset_i           (view[commit_q].offset),
      .data_valid_i       (view[commit_q].data_valid),
      .data_i             (view[commit_q].data),
      .poison_i           (view[commit_q].poison),
      .fence_finish_o     (fence_finish),
      .entry_valid_i      (valid_q),
      .entry_committed_i  (committed_q),
      .entry_load_block_i (load_block_q),
      .entry_fence_done_i (fence_done_q),
      .entry_rob_i        (rob_q),
      .atomic_valid_o     (atomic_valid_o),
      .atomic_op_o        (atomic_op_o),
      .atomic_amo_o       (atomic_amo_o),
      .atomic_size_o      (atomic_size_o),
      .atomic_pa_o        (atomic_pa_o),
      .atomic_fault_o     (atomic_fault_o),
      .atomic_data_valid_o(atomic_data_valid_o),
      .atomic_data_o      (atomic_data_o),
      .atomic_poison_o    (atomic_poison_o),
      .atomic_done_i      (atomic_done_i),
      .op_done_valid_o    (op_done_valid_o),
      .op_done_o          (op_done_o),
      .fence_block_valid_o(fence_block_valid_o),
      .fence_block_rob_o  (fence_block_rob_o),
      .stores_drained_o   (stores_drained_o),
      .wake_fence_done_o  (wake_fence_done_o),
      .io_st_valid_o      (io_st_valid_o),
      .io_st_ready_i      (io_st_ready_i),
      .io_st_denied_i     (io_st_denied_i),
      .io_take_o          (io_take),
      .io_denied_valid_o  (io_denied_valid_o),
      .io_denied_idx_o    (io_denied_idx_o),
      .io_st_pa_o         (io_st_pa_o),
      .io_st_size_o       (io_st_size_o),
      .io_st_data_o       (io_st_data_o),
      .io_st_poison_o     (io_st_poison_o),
      .io_st_rob_idx_o    (io_st_rob_idx_o)
  );

  assign io_st_ack_o = io_take;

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
    end else begin
      valid_q      <= valid_d;
      committed_q  <= committed_d;
      addr_valid_q <= addr_valid_d;
      data_valid_q <= data_valid_d;
      fence_done_q <= fence_done_d;
      split_wait_q <= split_wait_d;
      high_valid_q <= high_valid_d;
    end
  end

  // ENTRY FIELDS
  // An address write of the size wins over a dispatch write to the same entry. The dispatch enable
  // comes last out of the slot decode, so it takes the final select and the address write is muxed first.
  entry_vec_t size_addr_write;
  lcr_size_e [SQ_DEPTH-1:0] size_addr;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      size_addr_write[e] = field_addr_low && addr_wr_idx_i == SQ_IDX_W'(e);
      size_addr[e] = size_addr_write[e] ? addr_wr_size_i : size_q[e];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      size_q[e] <= named[e] && !valid_q[e] && !size_addr_write[e] ? named_disp[e].size : size_addr[e];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      if (named[e] && !valid_q[e]) begin
        op_q[e]         <= named_disp[e].op;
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

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      fwd_cand[e] = valid_q[e] && addr_valid_q[e] && !fault_q[e] && writes_q[e];
      fwd_ok[e]   = is_store_q[e] && data_valid_q[e];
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
        .offset_i(rotate),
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

  assign sq_committed_o = has_committed;

  // DATA WAKE
  logic data_wake_q;
  sq_idx_t data_wake_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wake_q <= 1'b0;
    end else begin
      data_wake_q <= data_wr;
    end
  end

  always_ff @(posedge clk_i) begin
    data_wake_idx_q <= data_idx;
  end

  assign wake_sq_data_valid_o = data_wake_q;
  assign wake_sq_data_idx_o   = data_wake_idx_q;

  // ASSERTIONS
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state bits of the written entries are checked.
  entry_view_t addr_entry;
  entry_view_t data_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign addr_entry = view[addr_wr_idx_i];
  assign data_entry = view[data_idx];

`ifndef LCR_SYNTHESIS
  // Entries whose uncached store has been answered, until they are allocated again
  entry_vec_t io_answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_answered_q <= '0;
    end else begin
      io_answered_q <= (io_answered_q | (io_take ? entry_vec_t'(1) << commit_q : '0)) & ~alloc;
    end
  end
`endif

  `LCR_ASSERT(
      SqAddrWrLive,
      addr_wr_valid_i |-> addr_entry.valid && !addr_entry.committed && (addr_wr_high_i ? addr_entry.split_wait : !addr_entry.addr_valid))
  `LCR_ASSERT(
      SqDataWrLive,
      std_issue_valid_i && std_issue_ready_o |-> data_entry.valid && !data_entry.committed && !data_entry.data_valid)
  `LCR_ASSERT(
      SqCommittedStoreComplete,
      has_committed && is_store_q[head_q] |-> view[head_q].addr_valid && view[head_q].data_valid && !view[head_q].fault)
  `LCR_ASSERT(SqSplitNotCommitted, has_committed |-> !view[head_q].split_wait)
  `LCR_COVER(SqSplitForward, |fwd_rsp_o[0].mask && |(high_valid_q & valid_q))
  `LCR_ASSERT(SqStdReadyStays, $past(std_issue_ready_o) |-> std_issue_ready_o)
  // The offer stands until its answer is taken, unless a flush kills the store before its grant.
  `LCR_ASSERT(SqIoStHeld, io_st_valid_o && !io_take && !flush_valid_i |=> io_st_valid_o && $stable
                          ({io_st_pa_o, io_st_size_o, io_st_data_o, io_st_poison_o}))
  `LCR_ASSERT(SqIoAnswerOffered, io_st_ready_i |-> io_st_valid_o)
  `LCR_ASSERT(SqIoStOnce, io_st_valid_o |-> !io_answered_q[commit_q])
  `LCR_COVER(SqIoAnswerWaits, io_st_ready_i && data_wr)
  `LCR_ASSERT_KNOWN(SqKnownCtrl, {csb_wr_valid_o, io_st_valid_o, st_done_valid_o, op_done_valid_o,
                                  fence_block_valid_o, stores_drained_o, sq_free_o,
                                  sq_head_uncommitted_valid_o})

  `LCR_COVER(SqFlushAfterCommit, flush_valid_i && |kill && has_committed)
  `LCR_COVER(SqDoneBothPorts, &st_done_valid_o)
  `LCR_COVER(SqFwdData, |fwd_rsp_o[0].mask)
  `LCR_COVER(SqFwdReplay, fwd_rsp_o[0].replay)

endmodule
