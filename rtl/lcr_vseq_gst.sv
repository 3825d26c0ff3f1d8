// Group store engine of the vector sequencer: aligned 32-byte windows of a vector store into the CSB.
module lcr_vseq_gst
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // START
    input  logic                       start_i,
    input  logic         [VSLOT_W-1:0] start_slot_i,
    input  logic         [ VREG_W-1:0] start_vd_i,
    input  xword_t                     start_base_i,
    input  logic         [        3:0] start_rows_i,
    input  lcr_vgrp_op_t               start_op_i,
    input  logic         [ VSLOTS-1:0] kill_i,
    output logic                       busy_o,

    // LANES
    input  logic      [LD_PIPES-1:0] pipe_busy_i,
    output logic      [LD_PIPES-1:0] take_o,
    output lcr_vacc_t                acc_o,
    output epoch_t                   epoch_o,
    input  logic      [LD_PIPES-1:0] res_valid_i,  // window outcomes of this engine only
    input  lcr_vacc_t [LD_PIPES-1:0] res_acc_i,
    input  lcr_vres_t [LD_PIPES-1:0] res_i,
    input  logic                     wake_i,

    // VRF READ, while the element sequencer leaves the port alone
    input  logic                       rd_allow_i,
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    output logic                       rd_due_o,            // answers still owed to this engine
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,

    // CSB WRITE
    output logic                        csb_wr_valid_o,
    input  logic                        csb_wr_ready_i,
    output logic      [LINE_ADDR_W-1:0] csb_wr_line_o,
    output logic      [ LINE_BYTES-1:0] csb_wr_mask_o,
    output csb_word_t                   csb_wr_word_o,

    // END
    output logic            done_o,
    output logic            fallback_o,      // run the store element by element
    output logic [VL_W-1:0] fallback_elem_o  // from this element on
);

  `include "lcr_assert.svh"

  localparam int unsigned WIN_BYTES = 32;
  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = 3;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned DUE_W = 4;

  typedef logic [GWIN_W-1:0] win_t;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_RUN  = 2'd1,
    ST_STOP = 2'd2   // a window faulted, drain before the hand-over
  } state_e;

  // Active bytes of one register of the store data group
  function automatic logic [WIN_BYTES-1:0] row_act(logic vm, logic [1:0] dlog,
                                                   logic [GBYTE_W-1:0] lo, logic [GBYTE_W-1:0] hi,
                                                   logic [VLEN-1:0] mask, win_t row_index);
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

  state_e state_q, state_d;

  // START
  // The start and its operands are registered first, because the start decision is a long path.
  logic start_q;
  logic [VSLOT_W-1:0] start_slot_q;
  logic [VREG_W-1:0] start_vd_q;
  xword_t start_base_q;
  logic [3:0] start_rows_q;
  lcr_vgrp_op_t start_op_q;

  // OPERATION
  logic [VSLOT_W-1:0] slot_q;
  logic [VREG_W-1:0] vd_q;
  logic [4:0] rot_q;  // base mod 32
  win_t rows_q;
  win_t windows_q;
  lcr_vgrp_op_t op_q;

  // READS
  logic [VLEN-1:0] mask_q;
  logic mask_asked_q, mask_asked_d;
  logic mask_due_q, mask_due_d;  // the next answer is the mask
  logic rd_valid_q, rd_valid_d;
  logic rd_is_mask_q;
  logic [VREG_W-1:0] rd_reg_q;
  win_t rd_row_q, rd_row_d;  // next row to ask for
  logic [DUE_W-1:0] due_q, due_d;

  // RING
  win_t asm_q, asm_d;  // next window to assemble
  logic [VLEN-1:0] prev_row_q;
  logic [WIN_BYTES-1:0] prev_act_q;
  logic [RING-1:0][VLEN-1:0] ring_data_q;
  logic [RING-1:0][WIN_BYTES-1:0] ring_act_q;
  logic [RING-1:0][LINE_ADDR_W-1:0] ring_line_q;
  logic [RING-1:0] ring_half_q;
  logic [RING-1:0] ring_ready_q, ring_ready_d;  // done or passed over, waiting for the writer

  // ISSUE AND OUTCOMES
  win_t iss_q, iss_d;  // next window to issue
  va_t iss_va_q, iss_va_d;
  win_t wr_q, wr_d;  // next window to write
  logic [2:0] live_q, live_d;  // windows of the current epoch in the lanes
  win_t stop_q, stop_d;
  epoch_t epoch_q, epoch_d;
  logic wait_q, wait_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [3:0] inflight_q;  // windows in V0 to V3, by cycle since issue

  // CSB write register
  logic cw_valid_q, cw_valid_d;
  logic [LINE_ADDR_W-1:0] cw_line_q;
  logic [LINE_BYTES-1:0] cw_mask_q;
  csb_word_t cw_word_q;

  // VRF READ REQUESTS
  logic rd_fire;
  logic rd_free;
  logic ask_mask;
  logic ask_row;
  logic rsp_mask;
  logic rsp_row;

  assign rd_fire  = rd_valid_q && vrf_rd_ready_i;
  assign rd_free  = (!rd_valid_q || vrf_rd_ready_i) && rd_allow_i;
  assign ask_mask = state_q == ST_RUN && !op_q.vm && !mask_asked_q && rd_free;
  // A store has at most eight rows, so a row's window always finds its ring entry free.
  assign ask_row  = state_q == ST_RUN && (op_q.vm || mask_asked_q) && rd_row_q < rows_q && rd_free;
  assign rsp_mask = vrf_rd_rsp_valid_i && mask_due_q;
  assign rsp_row  = vrf_rd_rsp_valid_i && !mask_due_q;

  always_ff @(posedge clk_i) begin
    if (ask_mask || ask_row) begin
      rd_is_mask_q <= ask_mask;
      rd_reg_q     <= ask_mask ? op_q.vmask : vd_q + VREG_W'(rd_row_q);
    end
    if (rsp_mask) begin
      mask_q <= vrf_rd_rsp_data_i;
    end
  end

  assign vrf_rd_valid_o = rd_valid_q;
  assign vrf_rd_o.vreg  = rd_reg_q;
  assign rd_due_o       = due_q != '0;

  // WINDOW ASSEMBLY
  // Window w is rows w - 1 and w side by side, taken from byte 32 - o, so window byte j is data byte
  // 32w + j - o. With an offset base the last window holds only the top of the last row.
  logic [VLEN-1:0] asm_row;
  logic [WIN_BYTES-1:0] asm_row_act;
  logic asm_last;
  logic asm_fire;
  logic [VLEN-1:0] asm_data;
  logic [WIN_BYTES-1:0] asm_act;

  win_t held;  // windows in the ring

  assign held = asm_q - wr_q;
  assign asm_last = state_q == ST_RUN && rot_q != '0 && asm_q == rows_q && asm_q < windows_q &&
      32'(held) < RING;
  assign asm_fire = (state_q == ST_RUN && rsp_row) || asm_last;
  assign asm_row = rsp_row ? vrf_rd_rsp_data_i : '0;
  assign asm_row_act = rsp_row ? row_act(op_q.vm, op_q.dlog, op_q.lo, op_q.hi, mask_q, asm_q) : '0;

  assign asm_data = VLEN'({asm_row, prev_row_q} >> (8 * (WIN_BYTES - 32'(rot_q))));
  assign asm_act = WIN_BYTES'({asm_row_act, prev_act_q} >> (WIN_BYTES - 32'(rot_q)));

  always_ff @(posedge clk_i) begin
    if (asm_fire) begin
      ring_data_q[asm_q[RING_W-1:0]] <= asm_data;
      ring_act_q[asm_q[RING_W-1:0]]  <= asm_act;
    end
    if (asm_fire || (start_q && state_q == ST_IDLE)) begin
      prev_row_q <= asm_fire ? asm_row : '0;
      prev_act_q <= asm_fire ? asm_row_act : '0;
    end
  end

  // ISSUE
  // A window goes down pipe 0, or pipe 1 while a replay holds pipe 0, as one access at its first word
  // with an active byte. A window without one is passed over.
  logic [WIN_BYTES-1:0] iss_act;
  logic [3:0] iss_words;
  logic [1:0] iss_first;
  logic iss_ready;
  logic iss_ghost;
  logic [LD_PIPES-1:0] take;
  logic step;

  // The active mask of the next window is kept in a flop, so the pipe choice starts from flops. It is
  // taken from the ring, from the window being assembled, or from a window that rewinds.
  logic [WIN_BYTES-1:0] iss_act_q, iss_act_d;
  win_t iss_next;

  assign iss_act  = iss_act_q;
  assign iss_next = iss_q + 1'b1;


  always_comb begin
    for (int k = 0; k < 4; k++) begin
      iss_words[k] = |iss_act[8*k+:8];
    end
    iss_first = '0;
    for (int k = 3; k >= 0; k--) begin
      if (iss_words[k]) begin
        iss_first = 2'(k);
      end
    end
  end

  assign iss_ready = state_q == ST_RUN && !wait_q && iss_q < asm_q;
  assign iss_ghost = iss_words == '0;

  always_comb begin
    take = '0;
    if (iss_ready && !iss_ghost) begin
      if (!pipe_busy_i[0]) begin
        take = 2'b01;
      end else if (!pipe_busy_i[1]) begin
        take = 2'b10;
      end
    end
  end

  assign step   = iss_ready && (iss_ghost || take != '0);
  assign take_o = take;

  always_comb begin
    acc_o = '0;
    acc_o.is_store = 1'b1;
    acc_o.epoch = epoch_q;
    acc_o.size = SIZE_D;
    acc_o.va = {iss_va_q[VA_W-1:5], iss_first, 3'b000};
    acc_o.elem_va = iss_va_q;
    acc_o.grp.valid = 1'b1;
    acc_o.grp.words = iss_words >> iss_first;
    acc_o.grp.pos = iss_first;
    acc_o.grp.slot = slot_q;
    acc_o.grp.vd = vd_q;
    acc_o.grp.win = iss_q;
    acc_o.grp.win_va = iss_va_q;
    acc_o.grp.act = iss_act;
  end

  // OUTCOMES
  // Outcomes come in issue order, one window a cycle at most.
  logic res_any;
  lcr_vacc_t res_acc;
  lcr_vres_t res;
  logic res_live;
  logic res_done;
  logic res_rewind;
  logic res_fault;

  assign res_any = res_valid_i != '0;
  assign res_acc = res_valid_i[0] ? res_acc_i[0] : res_acc_i[1];
  assign res = res_valid_i[0] ? res_i[0] : res_i[1];
  assign res_live = res_any && res_acc.epoch == epoch_q && state_q == ST_RUN;
  assign res_done = res_live && res.outcome == VOUT_DONE;
  assign res_rewind = res_live && res.outcome == VOUT_RETRY;

  // Active mask of the next window to issue
  always_comb begin
    iss_act_d = iss_act_q;
    if (step) begin
      iss_act_d = asm_fire && asm_q == iss_next ? asm_act : ring_act_q[iss_next[RING_W-1:0]];
    end else if (asm_fire && asm_q == iss_q) begin
      iss_act_d = asm_act;
    end
    if (res_rewind) begin
      iss_act_d = res_acc.grp.act;
    end
  end

  always_ff @(posedge clk_i) begin
    iss_act_q <= iss_act_d;
  end
  assign res_fault = res_live && res.outcome == VOUT_FAULT;

  always_ff @(posedge clk_i) begin
    if (res_done) begin
      ring_line_q[res_acc.grp.win[RING_W-1:0]] <= res.pa[PA_W-1:LINE_OFF_W];
      ring_half_q[res_acc.grp.win[RING_W-1:0]] <= res.pa[5];
    end
  end

  // WRITES
  // Windows go into the write register in window order, one a cycle, whenever it is empty or the CSB
  // takes it. A window is taken from the outcome register in the cycle its outcome arrives, and from its
  // ring entry once it has waited. A window without an active byte is passed over in its turn.
  logic wr_arrives;
  logic wr_ready;
  logic wr_ghost;
  logic wr_take;
  logic wr_load;
  logic [LINE_ADDR_W-1:0] wr_line;
  logic wr_half;
  logic [WIN_BYTES-1:0] wr_act;

  assign wr_arrives = res_done && res_acc.grp.win == wr_q;
  assign wr_ready = state_q != ST_IDLE && wr_q < asm_q &&
      (ring_ready_q[wr_q[RING_W-1:0]] || wr_arrives);
  assign wr_act = ring_act_q[wr_q[RING_W-1:0]];
  assign wr_ghost = wr_act == '0;
  assign wr_take = wr_ready && (!cw_valid_q || csb_wr_ready_i);
  assign wr_load = wr_take && !wr_ghost;
  assign wr_line = wr_arrives ? res.pa[PA_W-1:LINE_OFF_W] : ring_line_q[wr_q[RING_W-1:0]];
  assign wr_half = wr_arrives ? res.pa[5] : ring_half_q[wr_q[RING_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      cw_line_q <= wr_line;
      cw_mask_q <= wr_half ? {wr_act, 32'd0} : {32'd0, wr_act};
      cw_word_q <= ring_data_q[wr_q[RING_W-1:0]];
    end
  end

  always_comb begin
    ring_ready_d = ring_ready_q;
    if (asm_fire) begin
      ring_ready_d[asm_q[RING_W-1:0]] = 1'b0;
    end
    if (step && iss_ghost) begin
      ring_ready_d[iss_q[RING_W-1:0]] = 1'b1;
    end
    if (res_done) begin
      ring_ready_d[res_acc.grp.win[RING_W-1:0]] = 1'b1;
    end
    if (wr_take) begin
      ring_ready_d[wr_q[RING_W-1:0]] = 1'b0;
    end
    if (state_q == ST_IDLE) begin
      ring_ready_d = '0;
    end
  end

  assign csb_wr_valid_o = cw_valid_q;
  assign csb_wr_line_o  = cw_line_q;
  assign csb_wr_mask_o  = cw_mask_q;
  assign csb_wr_word_o  = cw_word_q;

  // CONTROL
  logic drained;

  assign drained = inflight_q == '0 && !cw_valid_q && due_q == '0 && !rd_valid_q;

  always_comb begin
    state_d      = state_q;
    mask_asked_d = mask_asked_q || ask_mask;
    mask_due_d   = mask_due_q;
    rd_valid_d   = rd_valid_q;
    rd_row_d     = rd_row_q + win_t'(ask_row);
    due_d        = due_q + DUE_W'(rd_fire) - DUE_W'(vrf_rd_rsp_valid_i);
    asm_d        = asm_q + win_t'(asm_fire);
    iss_d        = iss_q;
    iss_va_d     = iss_va_q;
    wr_d         = wr_q + win_t'(wr_take);
    stop_d       = stop_q;
    epoch_d      = epoch_q;
    wait_d       = wait_q;
    timer_d      = timer_q;
    cw_valid_d   = (cw_valid_q && !csb_wr_ready_i) || wr_load;
    done_o       = 1'b0;
    fallback_o   = 1'b0;

    // reads
    if (ask_mask || ask_row) begin
      rd_valid_d = 1'b1;
    end else if (rd_fire) begin
      rd_valid_d = 1'b0;
    end
    if (rd_fire && rd_is_mask_q) begin
      mask_due_d = 1'b1;
    end
    if (rsp_mask) begin
      mask_due_d = 1'b0;
    end

    // issue
    if (step) begin
      iss_d    = iss_q + 1'b1;
      iss_va_d = iss_va_q + va_t'(WIN_BYTES);
    end

    // waiting for a wake
    if (wait_q) begin
      timer_d = timer_q - 1'b1;
      if (wake_i || timer_q == '0) begin
        wait_d = 1'b0;
      end
    end

    // outcomes
    // A done window waits in its ring entry until the writer takes it, so a retry rewinds only the
    // issue.
    live_d = live_q + 3'(take != '0) - 3'(res_done);
    if (res_rewind) begin
      iss_d    = res_acc.grp.win;
      iss_va_d = res_acc.grp.win_va;
      live_d   = '0;
      epoch_d  = epoch_q + 1'b1;
      wait_d   = res.wake == VWAKE_EVENT;
      timer_d  = '1;
    end
    if (res_fault) begin
      state_d = ST_STOP;
      stop_d  = res_acc.grp.win;
      live_d  = '0;
      epoch_d = epoch_q + 1'b1;
      wait_d  = 1'b0;
    end

    case (state_q)
      ST_IDLE: begin
        if (start_q) begin
          state_d      = ST_RUN;
          mask_asked_d = 1'b0;
          mask_due_d   = 1'b0;
          rd_row_d     = '0;
          asm_d        = '0;
          iss_d        = '0;
          iss_va_d     = {start_base_q[VA_W-1:5], 5'd0};
          wr_d         = '0;
          live_d       = '0;
          stop_d       = '0;
          wait_d       = 1'b0;
        end
      end
      ST_RUN: begin
        if (wr_q == windows_q && drained) begin
          done_o  = 1'b1;
          state_d = ST_IDLE;
        end
      end
      ST_STOP: begin
        if (wr_q == stop_q && drained) begin
          fallback_o = 1'b1;
          state_d    = ST_IDLE;
        end
      end
      default: ;
    endcase
  end

  // The hand-over starts at the first element of the failing window, whose first data byte is 32w - o.
  logic [GBYTE_W-1:0] stop_byte;

  assign stop_byte = stop_q == '0 ? '0 : GBYTE_W'({stop_q, 5'd0}) - GBYTE_W'(rot_q);
  assign fallback_elem_o = VL_W'(stop_byte >> op_q.dlog);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      start_q      <= 1'b0;
      mask_asked_q <= 1'b0;
      mask_due_q   <= 1'b0;
      rd_valid_q   <= 1'b0;
      rd_row_q     <= '0;
      due_q        <= '0;
      asm_q        <= '0;
      iss_q        <= '0;
      wr_q         <= '0;
      ring_ready_q <= '0;
      live_q       <= '0;
      stop_q       <= '0;
      epoch_q      <= '0;
      wait_q       <= 1'b0;
      timer_q      <= '0;
      inflight_q   <= '0;
      cw_valid_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      start_q      <= start_i;
      mask_asked_q <= mask_asked_d;
      mask_due_q   <= mask_due_d;
      rd_valid_q   <= rd_valid_d;
      rd_row_q     <= rd_row_d;
      due_q        <= due_d;
      asm_q        <= asm_d;
      iss_q        <= iss_d;
      wr_q         <= wr_d;
      ring_ready_q <= ring_ready_d;
      live_q       <= live_d;
      stop_q       <= stop_d;
      epoch_q      <= epoch_d;
      wait_q       <= wait_d;
      timer_q      <= timer_d;
      inflight_q   <= {inflight_q[2:0], take != '0};
      cw_valid_q   <= cw_valid_d;
    end
  end

  // Operation fields and the address of the next window
  always_ff @(posedge clk_i) begin
    // Taken every idle cycle, so the start decision stays off the enables.
    if (state_q == ST_IDLE && !start_q) begin
      start_slot_q <= start_slot_i;
      start_vd_q   <= start_vd_i;
      start_base_q <= start_base_i;
      start_rows_q <= start_rows_i;
      start_op_q   <= start_op_i;
    end
    if (state_q == ST_IDLE && start_q) begin
      slot_q    <= start_slot_q;
      vd_q      <= start_vd_q;
      rot_q     <= start_base_q[4:0];
      rows_q    <= start_rows_q;
      windows_q <= start_rows_q + win_t'(start_base_q[4:0] != '0);
      op_q      <= start_op_q;
    end
    iss_va_q <= iss_va_d;
  end

  assign epoch_o = epoch_q;
  assign busy_o  = state_q != ST_IDLE || start_q;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{res_acc, res.cause, res.data, op_q.vd_old};
`endif

  `LCR_ASSERT(a_start_idle, start_i |-> state_q == ST_IDLE && !start_q)
  // A store runs here only after its non-speculative grant, and a granted store is never flushed.
  `LCR_ASSERT(a_never_killed, state_q != ST_IDLE |-> !kill_i[slot_q])
  `LCR_ASSERT(a_start_not_killed, start_q |-> !kill_i[start_slot_q])
  `LCR_ASSERT(a_one_outcome, !(res_valid_i == '1))
  `LCR_ASSERT(a_result_in_flight, res_any |-> inflight_q[3])
  `LCR_ASSERT(a_ring_bound, state_q != ST_IDLE |-> 32'(held) <= RING)
  `LCR_ASSERT(a_ring_order,
              state_q == ST_RUN |-> wr_q <= iss_q && iss_q <= asm_q && asm_q <= windows_q)
  `LCR_ASSERT(a_reads_in_group, state_q != ST_IDLE |-> rd_row_q <= rows_q && 32'(rows_q) <= RING)
  `LCR_ASSERT(a_window_in_group, take != '0 |-> iss_q < windows_q)
  `LCR_ASSERT(a_done_in_ring, res_done |-> res_acc.grp.win >= wr_q && res_acc.grp.win < asm_q)
  `LCR_ASSERT(a_write_issued, wr_ready |-> wr_q < iss_q)
  `LCR_ASSERT(a_stop_written_before, state_q == ST_STOP |-> wr_q <= stop_q)
  `LCR_ASSERT(a_no_answer_unasked, vrf_rd_rsp_valid_i |-> due_q != '0)
  `LCR_ASSERT(a_due_bound, 32'(due_q) <= RING + 1)
  `LCR_ASSERT(a_reader_alone, rd_valid_q |-> rd_allow_i)
  `LCR_ASSERT(a_store_mask, csb_wr_valid_o |-> csb_wr_mask_o != '0)
  `LCR_ASSERT(a_one_write_a_window, wr_load |=> cw_valid_q)
  `LCR_ASSERT(a_live_bound, live_q <= 3'd4 && (live_q == '0 || inflight_q != '0))
  `LCR_ASSERT(a_issue_mask, iss_ready |-> iss_act_q == ring_act_q[iss_q[RING_W-1:0]])
  `LCR_ASSERT_HANDSHAKE(a_vrf_rd, vrf_rd_valid_o, vrf_rd_ready_i, vrf_rd_o)
  `LCR_ASSERT_HANDSHAKE(a_csb_wr, csb_wr_valid_o, csb_wr_ready_i, {csb_wr_line_o, csb_wr_mask_o,
                                                                   csb_wr_word_o})
  `LCR_ASSERT_KNOWN(a_outputs_known, {take_o, vrf_rd_valid_o, csb_wr_valid_o, done_o, fallback_o,
                                      busy_o})

  `LCR_COVER(c_offset_base, take != '0 && rot_q != '0)
  `LCR_COVER(c_ghost, step && iss_ghost)
  `LCR_COVER(c_behind_replay, take == 2'b10)
  `LCR_COVER(c_retry, res_rewind)
  `LCR_COVER(c_back_to_back_writes, wr_load && cw_valid_q)
  `LCR_COVER(c_refused, cw_valid_q && !csb_wr_ready_i)
  `LCR_COVER(c_write_from_ring, wr_load && !wr_arrives)
  `LCR_COVER(c_ring_waits_full, cw_valid_q && !csb_wr_ready_i && 32'(held) == RING)
  `LCR_COVER(c_fault_while_refused, res_fault && cw_valid_q && !csb_wr_ready_i)
  `LCR_COVER(c_fallback, fallback_o)
  `LCR_COVER(c_last_window_waits,
             state_q == ST_RUN && rot_q != '0 && asm_q == rows_q && 32'(held) >= RING)
  `LCR_COVER(c_mask_read, rsp_mask)

endmodule
