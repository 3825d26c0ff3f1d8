// Group engine of the vector sequencer: 32-byte windows of group loads, two contexts and row writes.
module lcr_vseq_grp
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // START, into the next context
    input  logic                       start_i,
    input  logic         [VSLOT_W-1:0] start_slot_i,
    input  logic         [ VREG_W-1:0] start_vd_i,
    input  xword_t                     start_base_i,
    input  logic         [        3:0] start_rows_i,
    input  sq_idx_t                    start_sq_tail_i,
    input  lcr_vgrp_op_t               start_op_i,
    output logic                       can_start_o,

    // SLOTS
    input logic [VSLOT_W-1:0] head_i,
    input logic [ VSLOTS-1:0] kill_i,

    // LANES
    input  logic         [LD_PIPES-1:0]                pipe_busy_i,
    output logic         [LD_PIPES-1:0]                take_o,
    output lcr_vacc_t    [LD_PIPES-1:0]                acc_o,
    output epoch_t                                     epoch_o,
    input  logic         [LD_PIPES-1:0]                res_valid_i,
    input  lcr_vacc_t    [LD_PIPES-1:0]                res_acc_i,
    input  lcr_vres_t    [LD_PIPES-1:0]                res_i,
    input  logic         [LD_PIPES-1:0][3:0][XLEN-1:0] res_data_i,
    output logic         [ VSLOT_W-1:0]                res_slot_o,   // slot of the outcome register
    input  lcr_vgrp_op_t                               res_op_i,     // and its operation
    input  logic                                       wake_i,

    // VRF READ, while the element sequencer leaves the port alone
    input logic rd_allow_i,
    input logic [(1<<VREG_W)-1:0] reg_pending_i,  // registers an older load has still to write
    output logic vrf_rd_valid_o,
    input logic vrf_rd_ready_i,
    output lcr_vrf_rd_req_t vrf_rd_o,
    input logic vrf_rd_rsp_valid_i,
    input logic [VLEN-1:0] vrf_rd_rsp_data_i,

    // VRF WRITE
    output logic        vrf_wr_valid_o,
    output lcr_vrf_wr_t vrf_wr_o,

    // OUTCOMES
    output logic               done_o,          // last register of the slot written
    output logic [VSLOT_W-1:0] done_slot_o,
    output logic               rewind_o,        // every younger group load loses its start
    output logic [VSLOT_W-1:0] rewind_slot_o,
    output logic               fallback_o,      // the rewind slot runs again element by element
    output logic [        2:0] fallback_row_o,  // from this destination register on
    output logic [ VSLOTS-1:0] live_o,          // slots whose group load runs here
    output logic               busy_o
);

  `include "lcr_assert.svh"

  localparam int unsigned TIMER_W = 4;
  localparam int unsigned WIN_BYTES = 32;
  localparam int unsigned GHOST_STAGES = 4;

  typedef struct packed {
    logic                valid;
    logic [VSLOT_W-1:0]  slot;
    logic [VREG_W-1:0]   vd;
    logic [2:0]          rot;
    logic [GWORDS_W-1:0] left;
    logic [GWIN_W-1:0]   win;
    va_t                 va;
    sq_idx_t             sq_tail;
    lcr_vgrp_op_t        op;
    logic [3:0]          rows;
    logic                mask_ok;    // mask loaded, or vm set
    logic [3:0]          rows_seen;  // rows the reader has passed
  } context_t;

  // Active bytes of one destination register of a group load
  function automatic logic [WIN_BYTES-1:0] row_act(logic vm, logic [1:0] dlog,
                                                   logic [GBYTE_W-1:0] lo, logic [GBYTE_W-1:0] hi,
                                                   logic [VLEN-1:0] mask, logic [3:0] row_index);
    logic [WIN_BYTES-1:0] bits;
    logic [WIN_BYTES-1:0] result;
    case (dlog)
      2'd0: bits = mask[32*row_index[2:0]+:32];
      2'd1: bits = 32'(mask[16*row_index[2:0]+:16]);
      2'd2: bits = 32'(mask[8*row_index[2:0]+:8]);
      default: bits = 32'(mask[4*row_index[2:0]+:4]);
    endcase
    for (int b = 0; b < WIN_BYTES; b++) begin
      logic [GBYTE_W-1:0] byte_index;
      byte_index = GBYTE_W'({row_index, 5'(b)});
      result[b]  = byte_index >= lo && byte_index < hi &&
          (vm || (dlog[1] ? (dlog[0] ? bits[b/8] : bits[b/4]) : (dlog[0] ? bits[b/2] : bits[b])));
    end
    return result;
  endfunction

  context_t issue_q, issue_d;
  context_t issue_rd;  // with the reader's step of this cycle
  context_t next_q, next_d;
  context_t next_stay;  // without a start
  context_t next_rd;
  logic [VLEN-1:0] mask_issue_q, mask_issue_d;
  logic [VLEN-1:0] mask_next_q, mask_next_d;
  epoch_t epoch_q, epoch_d;
  logic wait_q, wait_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [VSLOTS-1:0] live_q, live_d;
  logic [3:0] inflight_q;  // windows in V1 to V3 and the outcome register

  // WINDOW OF THE ISSUE CONTEXT
  // While the issue context is empty, the next context writes its first window in the cycle in which it
  // moves, so a group load that starts into an idle engine loses no cycle.
  context_t cur;
  logic [VLEN-1:0] cur_mask;
  logic cur_act_ok;
  logic [3:0] cur_seen;  // rows of the context with an old entry, or needing none
  logic [2:0] first_word;
  logic [2:0] count;  // words of this window
  logic [3:0] end_word;
  logic split;
  logic [2:0] low_count;
  logic [2:0] high_count;
  logic last_window;
  logic [LD_PIPES-1:0] take;
  logic write;  // VR, the issue context writes its window
  logic write_ahead;  // write, before any rewind of this cycle
  logic move_ahead;
  logic cur_answer;  // the mask answer serves the context that writes windows
  logic leave;  // V0, the window register empties

  assign first_word = cur.va[5:3];
  assign count = cur.left > GWORDS_W'(4) ? 3'd4 : 3'(cur.left);
  assign end_word = {1'b0, first_word} + {1'b0, count};
  assign split = end_word > 4'd8;
  assign low_count = split ? 3'(4'd8 - {1'b0, first_word}) : count;
  assign high_count = count - low_count;
  assign last_window = cur.left <= GWORDS_W'(4);

  // Window w holds row w, and with an offset base the top of row w - 1 below it.
  logic [WIN_BYTES-1:0] act_cur;
  logic [WIN_BYTES-1:0] act_prev;
  logic [WIN_BYTES-1:0] win_act;
  logic [WIN_BYTES-1:0] low_bytes;
  logic low_any;
  logic high_any;
  logic completes_row;
  logic [3:0] done_row;
  logic [WIN_BYTES-1:0] done_act;
  logic merge;
  logic row_ready;
  logic issue_ok;
  logic ghost;
  logic both_halves;
  logic lone_high;

  // The active masks of rows w and w - 1 are kept in flops, so the window's halves and their pipes are
  // decided from flops. A mask answer for the issue context loads them at once, and after a rewind they are
  // worked out again in one cycle.
  logic act_ok_q, act_ok_d;
  logic [WIN_BYTES-1:0] act_cur_q, act_cur_d;
  logic [WIN_BYTES-1:0] act_prev_q, act_prev_d;
  logic [WIN_BYTES-1:0] act_ahead;  // row w + 1, or row w while the flops are stale
  logic [WIN_BYTES-1:0] act_behind;  // row w - 1
  logic [WIN_BYTES-1:0] act_first;  // row 0 of the next context
  logic [WIN_BYTES-1:0] answer_cur;  // rows w and w - 1 from a mask answer
  logic [WIN_BYTES-1:0] answer_prev;

  assign cur        = issue_q.valid ? issue_q : next_q;
  assign cur_mask   = issue_q.valid ? mask_issue_q : mask_next_q;
  assign cur_act_ok = issue_q.valid ? act_ok_q : next_q.mask_ok;
  assign act_cur    = issue_q.valid ? act_cur_q : act_first;
  assign act_prev   = issue_q.valid ? act_prev_q : '0;

  always_comb begin
    act_ahead = row_act(cur.op.vm, cur.op.dlog, cur.op.lo, cur.op.hi, cur_mask,
                        cur_act_ok ? cur.win + 1'b1 : cur.win);
    act_behind = issue_q.win == '0 ? '0 : row_act(issue_q.op.vm, issue_q.op.dlog, issue_q.op.lo,
                                                  issue_q.op.hi, mask_issue_q, issue_q.win - 1'b1);
    act_first = row_act(next_q.op.vm, next_q.op.dlog, next_q.op.lo, next_q.op.hi, mask_next_q, '0);
    answer_cur = row_act(cur.op.vm, cur.op.dlog, cur.op.lo, cur.op.hi, vrf_rd_rsp_data_i, cur.win);
    answer_prev = cur.win == '0 ? '0 :
        row_act(cur.op.vm, cur.op.dlog, cur.op.lo, cur.op.hi, vrf_rd_rsp_data_i, cur.win - 1'b1);
  end

  always_comb begin
    logic [2*WIN_BYTES-1:0] pair;
    pair = {act_cur, act_prev};
    win_act = WIN_BYTES'(pair >> (WIN_BYTES - 32'(cur.rot)));
    low_bytes = WIN_BYTES'((33'd1 << (8 * 32'(low_count))) - 33'd1);
    low_any = |(win_act & low_bytes);
    high_any = split && |(win_act & ~low_bytes);
    completes_row = !(cur.rot != '0 && cur.win == '0);
    done_row = cur.rot != '0 ? cur.win - 1'b1 : cur.win;
    done_act = cur.rot != '0 ? act_prev : act_cur;
    merge = completes_row && done_act != '1;
  end

  // The row that this window completes must have its old entry, whose data may still be on the way. An entry
  // that R1 allocates in this cycle counts, so the first window of a load does not wait a cycle behind R0.
  assign cur_seen = issue_q.valid ? issue_rd.rows_seen : next_rd.rows_seen;
  assign row_ready = !completes_row || cur_seen > done_row;
  assign issue_ok = cur.valid && !wait_q && cur.mask_ok && cur_act_ok && row_ready;
  assign ghost = !low_any && !high_any;
  assign both_halves = low_any && high_any;
  assign lone_high = !low_any && high_any;

  function automatic logic [3:0] run(logic [2:0] words);
    return 4'((5'd1 << words) - 5'd1);
  endfunction

  lcr_vacc_t low_acc;
  lcr_vacc_t high_acc;
  logic [XLEN-LINE_OFF_W-1:0] high_line;

  // next line of the window
  lcr_prefix_add #(
      .WIDTH(XLEN - LINE_OFF_W)
  ) u_high_line (
      .a_i    (cur.va[XLEN-1:LINE_OFF_W]),
      .b_i    ('0),
      .carry_i(1'b1),
      .sum_o  (high_line)
  );

  always_comb begin
    low_acc = '0;
    low_acc.epoch = epoch_q;
    low_acc.size = SIZE_D;
    low_acc.sq_tail = cur.sq_tail;
    low_acc.va = cur.va;
    low_acc.elem_va = cur.va;
    low_acc.grp.valid = 1'b1;
    low_acc.grp.split = both_halves;
    low_acc.grp.slot = cur.slot;
    low_acc.grp.vd = cur.vd;
    low_acc.grp.rot = cur.rot;
    low_acc.grp.left = cur.left;
    low_acc.grp.win = cur.win;
    low_acc.grp.win_va = cur.va;
    low_acc.grp.act = win_act;
    low_acc.grp.merge = merge;
    low_acc.grp.words = run(low_count);
    high_acc = low_acc;
    high_acc.va = {high_line, LINE_OFF_W'(0)};
    high_acc.grp.words = run(high_count);
    high_acc.grp.pos = 2'(low_count);
  end

  // WINDOW REGISTER
  // The window enters L0 from here, so the tag RAM inputs see a flop through the pipe's L0 select. Pipe 0's
  // request is the low half of a window with active bytes in both halves, or the one half to read. Pipe 1's
  // is the high half of the former and a copy of pipe 0's otherwise, so either pipe takes it unselected. The
  // payload is zero while the register is empty, because the lanes OR it with the element sequencer's.
  logic win_valid_q, win_valid_d;
  logic win_ghost_q, win_ghost_d;
  logic win_both_q, win_both_d;
  logic [VSLOT_W-1:0] win_slot_q, win_slot_d;
  lcr_vacc_t [LD_PIPES-1:0] win_acc_q, win_acc_d;
  logic restart;  // an outcome rewinds the engine

  always_comb begin
    take = '0;
    if (win_valid_q && !win_ghost_q) begin
      if (win_both_q) begin
        take = pipe_busy_i == '0 ? 2'b11 : 2'b00;
      end else if (!pipe_busy_i[0]) begin
        take = 2'b01;
      end else if (!pipe_busy_i[1]) begin
        take = 2'b10;
      end
    end
  end

  assign leave  = win_valid_q && (win_ghost_q || take != '0);
  assign write  = issue_ok && (!win_valid_q || leave) && !restart;
  assign take_o = take;

  always_comb begin
    win_valid_d = win_valid_q && !leave;
    win_ghost_d = win_ghost_q;
    win_both_d  = win_both_q;
    win_slot_d  = win_slot_q;
    win_acc_d   = leave ? '0 : win_acc_q;
    if (write) begin
      win_valid_d  = 1'b1;
      win_ghost_d  = ghost;
      win_both_d   = both_halves;
      win_slot_d   = cur.slot;
      win_acc_d[0] = lone_high ? high_acc : low_acc;
      win_acc_d[1] = both_halves ? high_acc : win_acc_d[0];
    end
    if (restart || kill_i[win_slot_d]) begin
      win_valid_d = 1'b0;
    end
    if (!win_valid_d) begin
      win_acc_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= win_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    win_ghost_q <= win_ghost_d;
    win_both_q  <= win_both_d;
    win_slot_q  <= win_slot_d;
    win_acc_q   <= win_acc_d;
  end

  assign acc_o = win_acc_q;

  // GHOST WINDOWS
  // A window without an active byte takes the lanes' latency in a shift register, so outcomes stay in
  // issue order.
  logic [GHOST_STAGES-1:0] ghost_valid_q;
  lcr_vacc_t [GHOST_STAGES-1:0] ghost_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_valid_q <= '0;
    end else begin
      ghost_valid_q <= {ghost_valid_q[GHOST_STAGES-2:0], leave && win_ghost_q};
    end
  end

  always_ff @(posedge clk_i) begin
    ghost_acc_q <= {ghost_acc_q[GHOST_STAGES-2:0], win_acc_q[0]};
  end

  // OUTCOME OF A WINDOW
  logic lane_any;
  logic res_any;
  logic res_ghost;
  lcr_vacc_t res_acc;
  logic res_live;
  logic res_fault;
  logic res_retry;
  logic res_event;
  logic res_done;
  logic res_old_missing;  // the row's old bytes have not arrived, so the window retries
  logic [3:0][XLEN-1:0] res_data;

  assign res_ghost = ghost_valid_q[GHOST_STAGES-1];
  assign lane_any = |(res_valid_i &{res_acc_i[1].grp.valid, res_acc_i[0].grp.valid});
  assign res_any = lane_any || res_ghost;
  assign res_acc = res_ghost ? ghost_acc_q[GHOST_STAGES-1] :
      res_valid_i[0] && res_acc_i[0].grp.valid ? res_acc_i[0] : res_acc_i[1];
  assign res_live = res_any && res_acc.epoch == epoch_q && live_q[res_acc.grp.slot] &&
      !kill_i[res_acc.grp.slot];
  assign res_slot_o = res_acc.grp.slot;

  always_comb begin
    res_fault = 1'b0;
    res_retry = 1'b0;
    res_event = 1'b0;
    res_data  = '0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (res_valid_i[pipe] && res_acc_i[pipe].grp.valid) begin
        res_fault = res_fault || res_i[pipe].outcome == VOUT_FAULT;
        res_retry = res_retry || res_i[pipe].outcome == VOUT_RETRY;
        res_event = res_event || res_i[pipe].wake == VWAKE_EVENT;
        res_data  = res_data | res_data_i[pipe];
      end
    end
  end

  assign res_done = res_live && !res_fault && !res_retry && !res_old_missing;

  // Slots younger than the window's own, counted from the oldest slot
  logic [VSLOTS-1:0] younger;

  always_comb begin
    for (int s = 0; s < VSLOTS; s++) begin
      // Three-bit differences, so the order wraps with the slot ring
      younger[s] = (VSLOT_W'(s) - head_i) > (res_acc.grp.slot - head_i);
    end
  end

  // ROW ASSEMBLY
  // Window w rotated right by the base offset lines up with register w. An offset base takes the
  // low bytes of a register from the carry, which holds the previous window.
  logic [VLEN-1:0] rotated;
  logic [VLEN-1:0] carry_q;
  logic [VLEN-1:0] row;
  logic row_write;
  logic [2:0] row_idx;

  always_comb begin
    logic [2*VLEN-1:0] twice;
    twice   = {res_data, res_data};
    rotated = VLEN'(twice >> (8 * 32'(res_acc.grp.rot)));
    for (int b = 0; b < WIN_BYTES; b++) begin
      row[8*b+:8] = res_acc.grp.rot != '0 && b < WIN_BYTES - 32'(res_acc.grp.rot) ?
          carry_q[8*b+:8] : rotated[8*b+:8];
    end
  end

  assign row_write = res_done && !(res_acc.grp.rot != '0 && res_acc.grp.win == '0);
  assign row_idx = res_acc.grp.rot != '0 && res_acc.grp.win != '0 ? 3'(res_acc.grp.win - 1'b1) :
      3'(res_acc.grp.win);

  always_ff @(posedge clk_i) begin
    if (res_done) begin
      carry_q <= rotated;
    end
  end

  // Inactive bytes come from the row's old entry.
  logic old_take;
  logic old_found;
  logic old_ready;
  logic [VLEN-1:0] merged;

  assign old_take = row_write && res_acc.grp.merge;
  assign res_old_missing = res_live && !res_fault && !res_retry && res_acc.grp.merge && !old_ready;

  logic wr_valid_q;
  lcr_vrf_wr_t wr_q;
  logic done_q;
  logic [VSLOT_W-1:0] done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      wr_valid_q <= row_write;
      done_q     <= res_done && res_acc.grp.left <= GWORDS_W'(4);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_write) begin
      wr_q.vreg <= res_acc.grp.vd + VREG_W'(row_idx);
      wr_q.be   <= '1;
      wr_q.data <= res_acc.grp.merge ? merged : row;
    end
    done_slot_q <= res_acc.grp.slot;
  end

  assign vrf_wr_valid_o = wr_valid_q;
  assign vrf_wr_o = wr_q;
  assign done_o = done_q;
  assign done_slot_o = done_slot_q;

  // REGISTER READER
  // R0 picks the issue context first, then the next context, and writes the row into the reader register.
  // A row in the register counts as seen for R0, and the context's count steps when the row leaves R1.
  logic tgt_issue;
  logic tgt_next;
  context_t tgt;
  logic [3:0] tgt_row;
  logic tgt_answer;
  logic [VLEN-1:0] tgt_mask;
  logic [WIN_BYTES-1:0] tgt_act;
  logic row_step;
  logic reader_valid;
  logic [VSLOT_W-1:0] reader_slot;
  logic issue_held;
  logic next_held;
  logic [3:0] issue_seen;
  logic [3:0] next_seen;
  logic mask_use;
  logic [VREG_W-1:0] mask_reg;
  logic old_busy;

  assign issue_held = reader_valid && issue_q.valid && issue_q.slot == reader_slot;
  assign next_held = reader_valid && next_q.valid && next_q.slot == reader_slot;
  assign issue_seen = issue_q.rows_seen + 4'(issue_held);
  assign next_seen = next_q.rows_seen + 4'(next_held);
  assign tgt_issue = issue_q.valid && (!issue_q.mask_ok || issue_seen < issue_q.rows);
  assign tgt_next = !tgt_issue && next_q.valid && (!next_q.mask_ok || next_seen < next_q.rows);
  assign tgt = tgt_issue ? issue_q : next_q;
  assign tgt_row = tgt_issue ? issue_seen : next_seen;
  // A row can enter R0 in the cycle its mask arrives, so a masked load does not wait a second cycle for it.
  // A rewound context that has seen all its rows wants the mask alone.
  assign tgt_answer = mask_use && !tgt.mask_ok && tgt.op.vmask == mask_reg && tgt_row < tgt.rows;
  assign tgt_mask = tgt_answer ? vrf_rd_rsp_data_i : tgt_issue ? mask_issue_q : mask_next_q;
  assign tgt_act = row_act(tgt.op.vm, tgt.op.dlog, tgt.op.lo, tgt.op.hi, tgt_mask, tgt_row);

  // Reader steps in the context whose row leaves R1

  always_comb begin
    issue_rd = issue_q;
    next_rd  = next_q;
    if (issue_held) begin
      issue_rd.rows_seen = issue_q.rows_seen + 4'(row_step);
    end
    if (next_held) begin
      next_rd.rows_seen = next_q.rows_seen + 4'(row_step);
    end
  end

  // CONTROL
  context_t from_window;
  context_t started;
  logic [3:0] window_rows;
  logic same_issue;

  // A retried window's operation may have left the issue context, and then it reads its mask again.
  assign window_rows = res_acc.grp.win + 4'(res_acc.grp.left >> 2);
  assign same_issue  = issue_q.valid && issue_q.slot == res_acc.grp.slot;

  always_comb begin
    from_window         = '0;
    from_window.valid   = 1'b1;
    from_window.slot    = res_acc.grp.slot;
    from_window.vd      = res_acc.grp.vd;
    from_window.rot     = res_acc.grp.rot;
    from_window.left    = res_acc.grp.left;
    from_window.win     = res_acc.grp.win;
    from_window.va      = res_acc.grp.win_va;
    from_window.sq_tail = res_acc.sq_tail;
    if (same_issue) begin
      from_window.op        = issue_rd.op;
      from_window.rows      = issue_rd.rows;
      from_window.mask_ok   = issue_rd.op.vm || (issue_rd.mask_ok && !move_ahead);
      from_window.rows_seen = issue_rd.rows_seen;
    end else begin
      from_window.op        = res_op_i;
      from_window.rows      = window_rows;
      from_window.mask_ok   = res_op_i.vm;
      from_window.rows_seen = window_rows;
    end

    started = '0;
    started.valid = 1'b1;
    started.slot = start_slot_i;
    started.vd = start_vd_i;
    started.rot = start_base_i[2:0];
    started.left = {start_rows_i, 2'b00} + GWORDS_W'(start_base_i[2:0] != '0);
    started.win = '0;
    started.va = {start_base_i[XLEN-1:3], 3'b000};
    started.sq_tail = start_sq_tail_i;
    started.op = start_op_i;
    started.rows = start_rows_i;
    started.mask_ok = start_op_i.vm;
    // An operation that loads every byte of its group reads no register.
    started.rows_seen  = start_op_i.vm && start_op_i.lo == '0 &&
        start_op_i.hi == GBYTE_W'({start_rows_i, 5'd0}) ? start_rows_i : '0;
  end

  logic next_move;
  logic mask_share;
  context_t mask_holder;

  assign next_move = !issue_q.valid || (write && last_window);
  assign mask_holder = move_ahead ? next_rd : issue_rd;
  assign mask_share  = mask_holder.valid && !mask_holder.op.vm && mask_holder.mask_ok &&
      mask_holder.op.vmask == start_op_i.vmask;
  assign can_start_o = !next_q.valid || move_ahead;

  always_comb begin
    issue_d   = issue_rd;
    next_stay = next_rd;
    epoch_d   = epoch_q;
    wait_d    = wait_q;
    timer_d   = timer_q;
    live_d    = live_q;

    if (next_move) begin
      issue_d   = next_rd;
      next_stay = '0;
    end
    if (write && !last_window) begin
      issue_d.va   = cur.va + va_t'(WIN_BYTES);
      issue_d.left = cur.left - GWORDS_W'(count);
      issue_d.win  = cur.win + 1'b1;
    end
    // a load of one window written from the next context
    if (write && last_window && !issue_q.valid) begin
      issue_d.valid = 1'b0;
    end
    if (start_i) begin
      live_d[start_slot_i] = 1'b1;
    end

    if (done_q) begin
      live_d[done_slot_q] = 1'b0;
    end

    // waiting for a wake
    if (wait_q) begin
      timer_d = timer_q - 1'b1;
      if (wake_i || timer_q == '0) begin
        wait_d = 1'b0;
      end
    end

    // A retry rewinds to its window, and a fault hands the operation to the element sequencer.
    // Either way every younger group load starts again later.
    if (restart) begin
      epoch_d = epoch_q + 1'b1;
      issue_d = res_fault ? '0 : from_window;
      next_stay = '0;
      live_d = live_d & ~younger;
      wait_d = res_retry && !res_fault && res_event;
      timer_d = '1;
      if (res_fault) begin
        live_d[res_acc.grp.slot] = 1'b0;
      end
    end

    // A mask answer serves every context with that mask register. The register cannot be renamed
    // away and written again while an operation that reads it is in flight, so the value is the same.
    // The answer to a killed operation's read is dropped, because a flush frees the register.
    if (mask_use) begin
      if (!restart && issue_d.valid && !issue_d.mask_ok && issue_d.op.vmask == mask_reg) begin
        issue_d.mask_ok = 1'b1;
      end
      if (next_stay.valid && !next_stay.mask_ok && next_stay.op.vmask == mask_reg) begin
        next_stay.mask_ok = 1'b1;
      end
    end

    // flush
    if (issue_d.valid && kill_i[issue_d.slot]) begin
      issue_d.valid = 1'b0;
    end
    if (next_stay.valid && kill_i[next_stay.slot]) begin
      next_stay.valid = 1'b0;
    end
    live_d = live_d & ~kill_i;
  end

  // NEXT CONTEXT
  // The start comes late from the slot queue, so it steers the valid bit alone. Whenever the next context is
  // empty or moves, its payload and mask register are loaded with what a start would bring. An older operation
  // in flight with the same mask register has read the same value, because the register cannot be renamed away
  // while that operation is in flight. A mask answer in the start cycle takes the place of that copy.
  logic next_stays;
  logic next_answer;
  context_t next_start;

  assign restart = res_live && (res_retry || res_fault || res_old_missing);
  assign next_stays = next_q.valid && !move_ahead;
  assign next_answer = mask_use && next_q.valid && !next_q.mask_ok && next_q.op.vmask == mask_reg;

  always_comb begin
    next_start = started;
    next_start.valid = start_i && !restart && !kill_i[start_slot_i];
    next_start.mask_ok = start_op_i.vm || (mask_use ? start_op_i.vmask == mask_reg : mask_share);
  end

  assign next_d = next_stays ? next_stay : next_start;

  always_comb begin
    if (next_stays) begin
      mask_next_d = next_answer ? vrf_rd_rsp_data_i : mask_next_q;
    end else if (mask_use) begin
      mask_next_d = vrf_rd_rsp_data_i;
    end else begin
      mask_next_d = move_ahead ? mask_next_q : mask_issue_q;
    end
  end

  // Active masks of the issue context
  // Their values do not depend on a rewind, which only clears act_ok, so the outcome and the flush reach the
  // flops through the last gate alone.
  assign write_ahead = issue_ok && (!win_valid_q || leave);
  assign move_ahead  = !issue_q.valid || (write_ahead && last_window);
  assign cur_answer  = mask_use && cur.valid && !cur.mask_ok && cur.op.vmask == mask_reg;

  always_comb begin
    act_ok_d   = act_ok_q;
    act_cur_d  = act_cur_q;
    act_prev_d = act_prev_q;
    if (write_ahead && !last_window) begin
      act_ok_d   = 1'b1;
      act_cur_d  = act_ahead;
      act_prev_d = act_cur;
    end else if (move_ahead) begin
      act_ok_d   = next_q.mask_ok;
      act_cur_d  = act_first;
      act_prev_d = '0;
    end else if (!act_ok_q) begin
      act_ok_d   = issue_q.mask_ok;
      act_cur_d  = act_ahead;
      act_prev_d = act_behind;
    end
    if (cur_answer) begin
      act_ok_d   = 1'b1;
      act_cur_d  = answer_cur;
      act_prev_d = answer_prev;
    end
    if (restart) begin
      act_ok_d = 1'b0;
    end
  end

  // Mask register of the issue context
  // It is chosen without the rewind as well. A rewind that meets the move of the next context or a mask answer
  // makes the context read its mask again.
  always_comb begin
    if (move_ahead) begin
      mask_issue_d = next_answer ? vrf_rd_rsp_data_i : mask_next_q;
    end else begin
      mask_issue_d = cur_answer ? vrf_rd_rsp_data_i : mask_issue_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_ok_q <= 1'b0;
    end else begin
      act_ok_q <= act_ok_d;
    end
  end

  always_ff @(posedge clk_i) begin
    act_cur_q  <= act_cur_d;
    act_prev_q <= act_prev_d;
  end

  // OLD ROWS
  // Entries of killed slots, of every younger load on a retry and of the window's own load on a fault
  logic [VSLOTS-1:0] dead_slots;

  assign dead_slots = kill_i | (restart ? younger : '0) |
      (res_live && res_fault ? VSLOTS'(1) << res_acc.grp.slot : '0);

  lcr_vseq_grp_old u_old (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .target_valid_i    (tgt_issue || tgt_next),
      .target_slot_i     (tgt.slot),
      .target_mask_ok_i  (tgt.mask_ok || tgt_answer),
      .target_vmask_i    (tgt.op.vmask),
      .target_vd_old_i   (tgt.op.vd_old),
      .target_row_i      (tgt_row),
      .target_act_i      (tgt_act),
      .row_step_o        (row_step),
      .reader_valid_o    (reader_valid),
      .reader_slot_o     (reader_slot),
      .flush_i           (restart),
      .dead_slots_i      (dead_slots),
      .rd_allow_i        (rd_allow_i),
      .reg_pending_i     (reg_pending_i),
      .vrf_rd_valid_o    (vrf_rd_valid_o),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (vrf_rd_o),
      .vrf_rd_rsp_valid_i(vrf_rd_rsp_valid_i),
      .vrf_rd_rsp_data_i (vrf_rd_rsp_data_i),
      .mask_use_o        (mask_use),
      .mask_reg_o        (mask_reg),
      .merge_slot_i      (res_acc.grp.slot),
      .merge_row_i       (row_idx),
      .merge_data_i      (row),
      .merge_take_i      (old_take),
      .old_found_o       (old_found),
      .old_ready_o       (old_ready),
      .merged_o          (merged),
      .busy_o            (old_busy)
  );

  assign rewind_o = restart;
  assign rewind_slot_o = res_acc.grp.slot;
  assign fallback_o = res_live && res_fault;
  assign fallback_row_o = row_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= '0;
      next_q     <= '0;
      epoch_q    <= '0;
      wait_q     <= 1'b0;
      timer_q    <= '0;
      live_q     <= '0;
      inflight_q <= '0;
    end else begin
      issue_q    <= issue_d;
      next_q     <= next_d;
      epoch_q    <= epoch_d;
      wait_q     <= wait_d;
      timer_q    <= timer_d;
      live_q     <= live_d;
      inflight_q <= {inflight_q[2:0], leave};
    end
  end

  always_ff @(posedge clk_i) begin
    mask_issue_q <= mask_issue_d;
    mask_next_q  <= mask_next_d;
  end

  assign epoch_o = epoch_q;
  assign live_o = live_q;
  assign busy_o = issue_q.valid || next_q.valid || win_valid_q || inflight_q != '0 || wr_valid_q || done_q ||
      old_busy;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  logic [3:0] win_words;  // words of the whole window in the register
  logic lone_low_split;  // the register holds the low half of a split window alone

  assign unused_bits = ^{res_acc, res_ghost, tgt, mask_holder, tgt_next, cur};
  assign win_words = win_acc_q[1].grp.left > GWORDS_W'(4) ? 4'd4 : 4'(win_acc_q[1].grp.left);
  assign lone_low_split = !win_both_q && win_acc_q[1].grp.pos == '0 &&
      {1'b0, win_acc_q[1].va[5:3]} + win_words > 4'd8;
`endif

  `LCR_ASSERT(a_start_free, start_i |-> can_start_o)
  `LCR_ASSERT(a_start_into_free_context, start_i |-> !next_stays)
  `LCR_ASSERT(a_split_both, leave && win_both_q |-> take == 2'b11)
  `LCR_ASSERT(a_one_half_copied, win_valid_q && !win_both_q |-> win_acc_q[1] == win_acc_q[0])
  `LCR_ASSERT(a_window_zero_when_empty, !win_valid_q |-> win_acc_q == '0)
  `LCR_ASSERT(a_window_slot, win_valid_q |-> win_acc_q[0].grp.slot == win_slot_q)
  `LCR_ASSERT(a_window_in_context, write |-> !win_valid_q || leave)
  `LCR_ASSERT(a_result_in_flight, res_any |-> inflight_q[3])
  `LCR_ASSERT(a_ghost_alone, !(res_ghost && lane_any))
  `LCR_ASSERT(a_split_together, lane_any && res_acc.grp.split |-> res_valid_i == 2'b11)
  `LCR_ASSERT(a_row_in_group, row_write |-> res_acc.grp.left >= GWORDS_W'(1))
  `LCR_ASSERT(a_merge_has_entry, res_live && res_acc.grp.merge |-> old_found)
  `LCR_ASSERT(a_reader_row_in_group,
              (tgt_issue || tgt_next) && (tgt.mask_ok || tgt_answer) |-> tgt_row < tgt.rows)
  `LCR_ASSERT_KNOWN(a_outputs_known, {take_o, vrf_wr_valid_o, vrf_rd_valid_o, done_o, rewind_o,
                                      busy_o})

  `LCR_COVER(c_split, write && both_halves)
  `LCR_COVER(c_lone_half, write && split && !both_halves && !ghost)
  `LCR_COVER(c_lone_high_pipe0, leave && take == 2'b01 && win_acc_q[0].grp.pos != '0)
  `LCR_COVER(c_ghost, write && ghost)
  `LCR_COVER(c_behind_replay, leave && take == 2'b10)
  `LCR_COVER(c_lone_low_behind_replay, leave && take == 2'b10 && lone_low_split)
  `LCR_COVER(c_window_waits, win_valid_q && !leave)
  `LCR_COVER(c_back_to_back, write && last_window && next_q.valid)
  `LCR_COVER(c_retry, res_live && res_retry && !res_fault)
  `LCR_COVER(c_fallback, fallback_o)
  `LCR_COVER(c_carry, row_write && res_acc.grp.rot != '0)
  `LCR_COVER(c_waits_old_row, cur.valid && !wait_q && cur.mask_ok && !row_ready)
  `LCR_COVER(c_old_missing, res_old_missing)

endmodule
