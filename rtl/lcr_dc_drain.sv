// Store drain lane of the data cache, from buffer line entries to array word writes.
module lcr_dc_drain
  import lcr_pkg::*;
#(
    parameter  int unsigned SLOTS  = 16,
    parameter  int unsigned WINDOW = 8,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE),
    localparam int unsigned RAMS   = BANKS * SUBBANKS
) (
    input logic clk_i,
    input logic rst_ni,

    // STORE BUFFER
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  lcr_drain_req_t req_i,
    output lcr_drain_rsp_t rsp_o,
    output logic           busy_o,
    input  logic           resource_event_i,  // the miss path freed something
    output logic           recheck_o,         // NEED_M given after such an event

    // PINNED LINES
    output logic [SLOTS-1:0]                  pin_valid_o,
    output logic [SLOTS-1:0][LINE_ADDR_W-1:0] pin_line_o,
    output logic [SLOTS-1:0][      WAY_W-1:0] pin_way_o,

    // CONTROL PIPE
    output logic                   check_valid_o,
    input  logic                   check_ready_i,
    output logic [     SLOT_W-1:0] check_slot_o,
    output logic [LINE_ADDR_W-1:0] check_line_o,
    input  logic                   result_valid_i,
    input  logic [     SLOT_W-1:0] result_slot_i,
    input  logic                   result_hit_i,
    input  logic [      WAY_W-1:0] result_way_i,

    // DATA ARRAY, slot A writes, slot B reads or writes
    input  logic           [     RAMS-1:0] load_next_i,  // RAMs the loads request in the next cycle
    input  logic                           urgent_i,     // a probe waits on a pinned line
    output logic                           forced_o,     // an access may take a load's RAM
    output logic                           wr_valid_o,
    output logic           [    SET_W-1:0] wr_set_o,
    output logic           [    WAY_W-1:0] wr_way_o,
    output logic           [   WORD_W-1:0] wr_word_o,
    output logic           [WORD_CW_W-1:0] wr_data_o,
    input  logic                           wr_gnt_i,
    output logic                           rd_valid_o,
    output logic           [    SET_W-1:0] rd_set_o,
    output logic           [    WAY_W-1:0] rd_way_o,
    output logic           [   WORD_W-1:0] rd_word_o,
    input  logic                           rd_gnt_i,
    input  logic           [WORD_CW_W-1:0] rd_data_i,
    output logic                           wr2_valid_o,
    output logic           [    SET_W-1:0] wr2_set_o,
    output logic           [    WAY_W-1:0] wr2_way_o,
    output logic           [   WORD_W-1:0] wr2_word_o,
    output logic           [WORD_CW_W-1:0] wr2_data_o,
    input  logic                           wr2_gnt_i,
    output lcr_err_event_t                 err_event_o   // W1, old word of a partial store
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_BYTES = XLEN / 8;

  typedef logic [WORDS_PER_LINE-1:0] word_set_t;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (32'(slot) == SLOTS - 1) ? '0 : slot + SLOT_W'(1);
  endfunction

  logic active_q;

  // SLOT STATE
  logic [SLOTS-1:0] valid_q;
  logic [SLOTS-1:0] sent_q;  // tag check issued
  logic [SLOTS-1:0] checked_q;  // tag check result in
  logic [SLOTS-1:0] hit_q;
  logic [SLOTS-1:0] passed_q;  // every word fed or response given
  logic [SLOTS-1:0] finished_q;  // response given
  logic [SLOTS-1:0] forced_q;  // an older entry of the line was refused
  logic [SLOTS-1:0] event_q;  // miss path event since accept
  logic [SLOTS-1:0] dep_q[SLOTS];  // older slots of the same line
  word_set_t todo_q[SLOTS];
  logic [WAY_W-1:0] way_q[SLOTS];
  lcr_drain_req_t [SLOTS-1:0] entry_q;
  logic [SLOT_W-1:0] tail_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] check_q;
  logic [SLOT_W-1:0] word_q;

  logic accept;
  logic [SLOTS-1:0] dep_new;
  word_set_t todo_new;
  logic check_fire;
  logic [SLOTS-1:0] finish_now;  // response given this cycle
  logic retire;

  // W0 FEED
  logic [SLOT_W-1:0] w0_slot;
  logic w0_active;
  logic w0_hit;
  logic w0_stream;
  logic w0_respond;
  logic w0_advance;
  logic w0_last;
  logic [SLOTS-1:0] need_m_now;
  word_set_t w0_todo;
  logic [WORD_W-1:0] w0_word;
  logic [WORD_BYTES-1:0] w0_mask;
  xword_t w0_data;
  logic w0_room;

  // LAST WRITES AND MERGE
  logic done_now;
  logic [SLOT_W-1:0] done_slot;
  csb_idx_t done_csb_idx;
  logic [SLOT_W-1:0] merge_slot;

  // ACCEPT
  // Ready stays low until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign req_ready_o = active_q && !valid_q[tail_q];
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      dep_new[slot] = valid_q[slot] && !finished_q[slot] && !finish_now[slot] &&
          entry_q[slot].line == req_i.line;
    end
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      todo_new[word] = |req_i.mask[word*WORD_BYTES+:WORD_BYTES];
    end
  end

  // TAG CHECK
  assign check_valid_o = valid_q[check_q] && !sent_q[check_q];
  assign check_slot_o = check_q;
  assign check_line_o = entry_q[check_q].line;
  assign check_fire = check_valid_o && check_ready_i;

  // W0 WORD FEED
  // Slots feed the window in arrival order, one word a cycle, lowest word first.
  assign w0_slot = word_q;
  assign w0_active = valid_q[w0_slot] && checked_q[w0_slot] && !passed_q[w0_slot];
  assign w0_hit = hit_q[w0_slot] && !forced_q[w0_slot];
  assign w0_todo = todo_q[w0_slot];
  assign w0_stream = w0_active && w0_hit && w0_todo != '0;
  assign w0_advance = w0_stream && w0_room;

  always_comb begin
    w0_word = '0;
    for (int word = WORDS_PER_LINE - 1; word >= 0; word--) begin
      if (w0_todo[word]) begin
        w0_word = WORD_W'(word);
      end
    end
  end

  assign w0_mask = entry_q[w0_slot].mask[w0_word*WORD_BYTES+:WORD_BYTES];
  assign w0_data = entry_q[w0_slot].data[w0_word*XLEN+:XLEN];
  assign w0_last = (w0_todo & ~(word_set_t'(1) << w0_word)) == '0;

  // A refused entry, or one with no bytes, answers from W0. A last write owns the response port
  // first, so W0 waits for a cycle without one.
  assign w0_respond = w0_active && !w0_stream && !done_now;
  assign need_m_now = w0_respond && !w0_hit ? SLOTS'(1) << w0_slot : '0;

  // WORD WINDOW
  lcr_dc_drain_window #(
      .SLOTS (SLOTS),
      .WINDOW(WINDOW)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (w0_advance),
      .push_ready_o  (w0_room),
      .push_slot_i   (w0_slot),
      .push_csb_idx_i(entry_q[w0_slot].csb_idx),
      .push_set_i    (entry_q[w0_slot].line[SET_W-1:0]),
      .push_way_i    (way_q[w0_slot]),
      .push_word_i   (w0_word),
      .push_last_i   (w0_last),
      .push_poison_i (entry_q[w0_slot].poison[w0_word]),
      .push_mask_i   (w0_mask),
      .push_data_i   (w0_data),
      .done_o        (done_now),
      .done_slot_o   (done_slot),
      .done_csb_idx_o(done_csb_idx),
      .load_next_i   (load_next_i),
      .urgent_i      (urgent_i),
      .forced_o      (forced_o),
      .wr_valid_o    (wr_valid_o),
      .wr_set_o      (wr_set_o),
      .wr_way_o      (wr_way_o),
      .wr_word_o     (wr_word_o),
      .wr_data_o     (wr_data_o),
      .wr_gnt_i      (wr_gnt_i),
      .rd_valid_o    (rd_valid_o),
      .rd_set_o      (rd_set_o),
      .rd_way_o      (rd_way_o),
      .rd_word_o     (rd_word_o),
      .rd_gnt_i      (rd_gnt_i),
      .rd_data_i     (rd_data_i),
      .wr2_valid_o   (wr2_valid_o),
      .wr2_set_o     (wr2_set_o),
      .wr2_way_o     (wr2_way_o),
      .wr2_word_o    (wr2_word_o),
      .wr2_data_o    (wr2_data_o),
      .wr2_gnt_i     (wr2_gnt_i),
      .merge_slot_o  (merge_slot),
      .merge_line_i  (entry_q[merge_slot].line),
      .err_event_o   (err_event_o)
  );

  // RESPONSE
  always_comb begin
    rsp_o = '0;
    if (done_now) begin
      rsp_o.valid   = 1'b1;
      rsp_o.csb_idx = done_csb_idx;
      rsp_o.status  = DRAIN_DONE;
    end else if (w0_respond) begin
      rsp_o.valid   = 1'b1;
      rsp_o.csb_idx = entry_q[w0_slot].csb_idx;
      rsp_o.status  = w0_hit ? DRAIN_DONE : DRAIN_NEED_M;
    end
  end

  // The head slot retires in the cycle of its response, so the slot is free one cycle sooner.
  always_comb begin
    finish_now = '0;
    if (done_now) begin
      finish_now[done_slot] = 1'b1;
    end
    if (w0_respond) begin
      finish_now[w0_slot] = 1'b1;
    end
  end

  assign retire = valid_q[head_q] && (finished_q[head_q] || finish_now[head_q]);

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      sent_q     <= '0;
      checked_q  <= '0;
      hit_q      <= '0;
      passed_q   <= '0;
      finished_q <= '0;
      forced_q   <= '0;
      event_q    <= '0;
      tail_q     <= '0;
      head_q     <= '0;
      check_q    <= '0;
      word_q     <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        dep_q[slot]  <= '0;
        todo_q[slot] <= '0;
        way_q[slot]  <= '0;
      end
    end else begin
      if (resource_event_i) begin
        event_q <= event_q | valid_q;
      end

      if (check_fire) begin
        sent_q[check_q] <= 1'b1;
        check_q <= next_slot(check_q);
      end

      if (result_valid_i) begin
        checked_q[result_slot_i] <= 1'b1;
        hit_q[result_slot_i]     <= result_hit_i;
        way_q[result_slot_i]     <= result_way_i;
      end

      if (w0_advance) begin
        todo_q[w0_slot][w0_word] <= 1'b0;
        if (w0_last) begin
          passed_q[w0_slot] <= 1'b1;
          word_q <= next_slot(word_q);
        end
      end

      if (w0_respond) begin
        passed_q[w0_slot] <= 1'b1;
        finished_q[w0_slot] <= 1'b1;
        word_q <= next_slot(word_q);
      end

      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((dep_q[slot] & need_m_now) != '0) begin
          forced_q[slot] <= 1'b1;
        end
      end

      if (done_now) begin
        finished_q[done_slot] <= 1'b1;
      end

      if (retire) begin
        valid_q[head_q] <= 1'b0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          dep_q[slot][head_q] <= 1'b0;
        end
        head_q <= next_slot(head_q);
      end

      if (accept) begin
        valid_q[tail_q]    <= 1'b1;
        sent_q[tail_q]     <= 1'b0;
        checked_q[tail_q]  <= 1'b0;
        hit_q[tail_q]      <= 1'b0;
        passed_q[tail_q]   <= 1'b0;
        finished_q[tail_q] <= 1'b0;
        forced_q[tail_q]   <= (dep_new & need_m_now) != '0;
        event_q[tail_q]    <= 1'b0;
        dep_q[tail_q]      <= dep_new;
        todo_q[tail_q]     <= todo_new;
        tail_q             <= next_slot(tail_q);
      end
    end
  end

  // Entries left unreset, valid_q guards them
  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_q[tail_q] <= req_i;
    end
  end

  // PINS AND BUSY
  // A line is pinned from its tag check until its last write, so probes wait and its way is not
  // chosen as a victim.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pin
    assign pin_valid_o[slot] = valid_q[slot] && checked_q[slot] && hit_q[slot] && !forced_q[slot] &&
        !finished_q[slot];
    assign pin_line_o[slot] = entry_q[slot].line;
    assign pin_way_o[slot] = way_q[slot];
  end

  assign busy_o = valid_q != '0;

  // The store buffer parks a NEED_M entry until the next retry. An event between the tag check
  // and the response would be lost, so the response asks for one more retry.
  assign recheck_o = need_m_now != '0 && (event_q[w0_slot] || resource_event_i);

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, req_i)
  `LCR_ASSERT_KNOWN(a_rsp_valid_known, rsp_o.valid)
  `LCR_ASSERT(a_no_ready_in_reset, !active_q |-> !req_ready_o)
  `LCR_ASSERT(
      a_result_expected,
      result_valid_i |-> valid_q[result_slot_i] && sent_q[result_slot_i] && !checked_q[result_slot_i])
  `LCR_ASSERT(a_done_after_all_words, done_now |-> passed_q[done_slot] && todo_q[done_slot] == '0)
  `LCR_ASSERT(a_finish_once, done_now |-> !finished_q[done_slot])
  `LCR_ASSERT(a_write_pinned, done_now |-> valid_q[done_slot])
  `LCR_COVER(c_need_m, rsp_o.valid && rsp_o.status == DRAIN_NEED_M)
  `LCR_COVER(c_forced, w0_respond && hit_q[w0_slot] && forced_q[w0_slot])
  `LCR_COVER(c_respond_waits, w0_active && !w0_stream && done_now)
  `LCR_COVER(c_full, valid_q == '1)
  `LCR_COVER(c_empty_mask, accept && req_i.mask == '0)
  `LCR_COVER(c_recheck, recheck_o)

endmodule
