// Group engine of the vector sequencer: 32-byte windows of group loads, two contexts and row writes.
module lcr_vseq_grp
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // START, into the next context
    input  logic                  start_i,
    input  logic    [VSLOT_W-1:0] start_slot_i,
    input  logic    [ VREG_W-1:0] start_vd_i,
    input  xword_t                start_base_i,
    input  logic    [        3:0] start_rows_i,
    input  sq_idx_t               start_sq_tail_i,
    output logic                  can_start_o,

    // SLOTS
    input logic [VSLOT_W-1:0] head_i,
    input logic [ VSLOTS-1:0] kill_i,

    // LANES
    input  logic      [LD_PIPES-1:0]                pipe_busy_i,
    output logic      [LD_PIPES-1:0]                take_o,
    output lcr_vacc_t [LD_PIPES-1:0]                acc_o,
    output epoch_t                                  epoch_o,
    input  logic      [LD_PIPES-1:0]                res_valid_i,
    input  lcr_vacc_t [LD_PIPES-1:0]                res_acc_i,
    input  lcr_vres_t [LD_PIPES-1:0]                res_i,
    input  logic      [LD_PIPES-1:0][3:0][XLEN-1:0] res_data_i,
    input  logic                                    wake_i,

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
    output logic               busy_o
);

  `include "lcr_assert.svh"

  localparam int unsigned TIMER_W = 4;
  localparam int unsigned WIN_BYTES = 32;

  typedef struct packed {
    logic                valid;
    logic [VSLOT_W-1:0]  slot;
    logic [VREG_W-1:0]   vd;
    logic [2:0]          rot;
    logic [GWORDS_W-1:0] left;
    logic [GWIN_W-1:0]   win;
    va_t                 va;
    sq_idx_t             sq_tail;
  } context_t;

  context_t issue_q, issue_d;
  context_t next_q, next_d;
  epoch_t epoch_q, epoch_d;
  logic wait_q, wait_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [VSLOTS-1:0] live_q, live_d;
  logic [3:0] inflight_q;  // windows in V1 to V3 and the outcome register

  // WINDOW OF THE ISSUE CONTEXT
  logic [2:0] first_word;
  logic [2:0] count;  // words of this window
  logic [3:0] end_word;
  logic split;
  logic [2:0] low_count;
  logic [2:0] high_count;
  logic last_window;
  logic [LD_PIPES-1:0] take;
  logic fire;

  assign first_word = issue_q.va[5:3];
  assign count = issue_q.left > GWORDS_W'(4) ? 3'd4 : 3'(issue_q.left);
  assign end_word = {1'b0, first_word} + {1'b0, count};
  assign split = end_word > 4'd8;
  assign low_count = split ? 3'(4'd8 - {1'b0, first_word}) : count;
  assign high_count = count - low_count;
  assign last_window = issue_q.left <= GWORDS_W'(4);

  // A split window needs both pipes in one cycle. A whole one takes pipe 0, or pipe 1 behind a replay.
  always_comb begin
    take = '0;
    if (issue_q.valid && !wait_q) begin
      if (split) begin
        take = pipe_busy_i == '0 ? 2'b11 : 2'b00;
      end else if (!pipe_busy_i[0]) begin
        take = 2'b01;
      end else if (!pipe_busy_i[1]) begin
        take = 2'b10;
      end
    end
  end

  assign fire   = take != '0;
  assign take_o = take;

  function automatic logic [3:0] run(logic [2:0] words);
    return 4'((5'd1 << words) - 5'd1);
  endfunction

  always_comb begin
    lcr_vacc_t base_acc;
    base_acc = '0;
    base_acc.epoch = epoch_q;
    base_acc.size = SIZE_D;
    base_acc.sq_tail = issue_q.sq_tail;
    base_acc.elem_va = issue_q.va;
    base_acc.grp.valid = 1'b1;
    base_acc.grp.split = split;
    base_acc.grp.slot = issue_q.slot;
    base_acc.grp.vd = issue_q.vd;
    base_acc.grp.rot = issue_q.rot;
    base_acc.grp.left = issue_q.left;
    base_acc.grp.win = issue_q.win;
    base_acc.grp.win_va = issue_q.va;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      acc_o[pipe] = base_acc;
      acc_o[pipe].va = issue_q.va;
      acc_o[pipe].elem_va = issue_q.va;
      acc_o[pipe].grp.words = run(low_count);
    end
    if (split) begin
      acc_o[1].va = {issue_q.va[XLEN-1:LINE_OFF_W] + 1'b1, LINE_OFF_W'(0)};
      acc_o[1].grp.words = run(high_count);
      acc_o[1].grp.pos = 2'(low_count);
    end
  end

  // OUTCOME OF A WINDOW
  logic res_any;
  lcr_vacc_t res_acc;
  logic res_live;
  logic res_fault;
  logic res_retry;
  logic res_event;
  logic res_done;
  logic [3:0][XLEN-1:0] res_data;

  assign res_any = |(res_valid_i &{res_acc_i[1].grp.valid, res_acc_i[0].grp.valid});
  assign res_acc = res_valid_i[0] && res_acc_i[0].grp.valid ? res_acc_i[0] : res_acc_i[1];
  assign res_live = res_any && res_acc.epoch == epoch_q && live_q[res_acc.grp.slot] &&
      !kill_i[res_acc.grp.slot];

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

  assign res_done = res_live && !res_fault && !res_retry;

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
      wr_q.data <= row;
    end
    done_slot_q <= res_acc.grp.slot;
  end

  assign vrf_wr_valid_o = wr_valid_q;
  assign vrf_wr_o = wr_q;
  assign done_o = done_q;
  assign done_slot_o = done_slot_q;

  // CONTROL
  context_t from_window;
  context_t started;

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

    started             = '0;
    started.valid       = 1'b1;
    started.slot        = start_slot_i;
    started.vd          = start_vd_i;
    started.rot         = start_base_i[2:0];
    started.left        = {start_rows_i, 2'b00} + GWORDS_W'(start_base_i[2:0] != '0);
    started.win         = '0;
    started.va          = {start_base_i[XLEN-1:3], 3'b000};
    started.sq_tail     = start_sq_tail_i;
  end

  logic next_move;

  assign next_move   = !issue_q.valid || (fire && last_window);
  assign can_start_o = !next_q.valid || next_move;

  always_comb begin
    issue_d = issue_q;
    next_d  = next_q;
    epoch_d = epoch_q;
    wait_d  = wait_q;
    timer_d = timer_q;
    live_d  = live_q;

    if (fire) begin
      issue_d.va   = issue_q.va + va_t'(WIN_BYTES);
      issue_d.left = issue_q.left - GWORDS_W'(count);
      issue_d.win  = issue_q.win + 1'b1;
    end
    if (next_move) begin
      issue_d = next_q;
      next_d  = '0;
    end
    if (start_i) begin
      next_d = started;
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
    if (res_live && (res_retry || res_fault)) begin
      epoch_d = epoch_q + 1'b1;
      issue_d = res_fault ? '0 : from_window;
      next_d  = '0;
      live_d  = live_d & ~younger;
      wait_d  = !res_fault && res_event;
      timer_d = '1;
      if (res_fault) begin
        live_d[res_acc.grp.slot] = 1'b0;
      end
    end

    // flush
    if (issue_d.valid && kill_i[issue_d.slot]) begin
      issue_d.valid = 1'b0;
    end
    if (next_d.valid && kill_i[next_d.slot]) begin
      next_d.valid = 1'b0;
    end
    live_d = live_d & ~kill_i;
  end

  assign rewind_o = res_live && (res_retry || res_fault);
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
      inflight_q <= {inflight_q[2:0], fire};
    end
  end

  assign epoch_o = epoch_q;
  assign busy_o  = issue_q.valid || next_q.valid || inflight_q != '0 || wr_valid_q || done_q;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^res_acc;
`endif

  `LCR_ASSERT(a_start_free, start_i |-> can_start_o)
  `LCR_ASSERT(a_split_both, fire && split |-> take == 2'b11)
  `LCR_ASSERT(a_result_in_flight, res_any |-> inflight_q[3])
  `LCR_ASSERT(a_split_together, res_any && res_acc.grp.split |-> res_valid_i == 2'b11)
  `LCR_ASSERT(a_row_in_group, row_write |-> res_acc.grp.left >= GWORDS_W'(1))
  `LCR_ASSERT_KNOWN(a_outputs_known, {take_o, vrf_wr_valid_o, done_o, rewind_o, busy_o})

  `LCR_COVER(c_split, fire && split)
  `LCR_COVER(c_behind_replay, fire && take == 2'b10)
  `LCR_COVER(c_back_to_back, fire && last_window && next_q.valid)
  `LCR_COVER(c_retry, res_live && res_retry && !res_fault)
  `LCR_COVER(c_fallback, fallback_o)
  `LCR_COVER(c_carry, row_write && res_acc.grp.rot != '0)

endmodule
