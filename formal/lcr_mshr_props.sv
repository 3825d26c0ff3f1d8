// Line, grant, grant-ack and wake properties of the miss path.
module lcr_mshr_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input logic       [LD_PIPES-1:0] ld_wait_o,
    input miss_wake_t [LD_PIPES-1:0] ld_mshr_o,

    input logic      [1:0] evict_valid_o,
    input lcr_mesi_e [1:0] evict_had_o,
    input miss_idx_t [1:0] evict_mshr_o,
    input logic            victim_read_done_i,
    input miss_idx_t       victim_read_mshr_i,

    input logic      acq_valid_o,
    input logic      acq_ready_i,
    input lcr_acq_t  acq_o,
    input logic      gnt_valid_i,
    input logic      gnt_ready_o,
    input lcr_gnt_t  gnt_i,
    input logic      gack_valid_o,
    input logic      gack_ready_i,
    input lcr_gack_t gack_o,

    input logic fill_valid_o,
    input logic fill_ready_i,
    input logic fill_done_i,
    input logic fill_pass_i,

    input logic probe_wait_i,
    input logic probe_held_o,

    input logic       fill_event_o,
    input miss_wake_t fill_event_mshr_o,

    // Some entry waits in the acquire queue (the queue count, not a port)
    input logic acq_waiting_i,

    // Free line of the proof, taken in the reset cycle (unused in simulation)
    input logic [LINE_ADDR_W-1:0] any_line_i
);

  localparam int unsigned SINKS = 2 ** SINK_W;
  localparam int unsigned WAKE_IDS = 2 ** MISS_WAKE_W;
  localparam int unsigned ENTRY_SLOTS = 2 ** MISS_IDX_W;
  localparam int unsigned FILL_DEPTH = 4;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // LINK EVENTS
  logic      acq_fire;
  logic      gnt_fire;
  logic      gnt_line;
  logic      last_beat;
  logic      gack_fire;
  mshr_idx_t acq_mshr;
  mshr_idx_t gnt_mshr;
  line_t     acq_line;

  assign acq_fire  = acq_valid_o && acq_ready_i;
  assign gnt_fire  = gnt_valid_i && gnt_ready_o;
  assign gnt_line  = gnt_fire && gnt_i.op inside {GNT_S, GNT_E, GNT_M};
  assign last_beat = gnt_line && gnt_i.beat;
  assign gack_fire = gack_valid_o && gack_ready_i;
  assign acq_mshr  = acq_o.source[MSHR_IDX_W-1:0];
  assign gnt_mshr  = gnt_i.source[MSHR_IDX_W-1:0];
  assign acq_line  = acq_o.addr[PA_W-1:LINE_OFF_W];

  // MSHRS
  // A source is open from its accepted acquire to the last beat of its grant.
  logic [MSHR_NUM-1:0] open_q;
  logic [MSHR_NUM-1:0] own_q;
  logic [MSHR_NUM-1:0] first_beat_q;
  logic [MSHR_NUM-1:0] still_open;

  always_comb begin
    still_open = open_q;
    if (last_beat && gnt_i.source < SOURCE_W'(MSHR_NUM)) still_open[gnt_mshr] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      own_q        <= '0;
      first_beat_q <= '0;
    end else begin
      if (gnt_line && gnt_i.source < SOURCE_W'(MSHR_NUM)) begin
        first_beat_q[gnt_mshr] <= !gnt_i.beat;
        if (gnt_i.beat) open_q[gnt_mshr] <= 1'b0;
      end
      if (acq_fire && acq_o.source < SOURCE_W'(MSHR_NUM)) begin
        open_q[acq_mshr]       <= 1'b1;
        own_q[acq_mshr]        <= acq_o.op == ACQ_M;
        first_beat_q[acq_mshr] <= 1'b0;
      end
    end
  end

  // GRANT-ACKS DUE
  logic [SINKS-1:0] gack_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gack_due_q <= '0;
    else begin
      if (gack_fire) gack_due_q[gack_o.sink] <= 1'b0;
      if (last_beat) gack_due_q[gnt_i.sink] <= 1'b1;
    end
  end

  // TRACKED LINE
  // The line is in flight from its acquire until its fill writes the tag. Fills write their tags in the
  // order of their last beats, so the checker counts the fills ahead of it.
  line_t       track_line;
  logic  [2:0] pending_fills_q;
  logic        track_open_q;
  logic        track_filling_q;
  logic  [2:0] track_ahead_q;
  logic  [2:0] pending_after_done;
  logic        track_last_beat;

`ifdef FORMAL
  line_t any_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) any_line_q <= any_line_i;
  end

  assign track_line = any_line_q;
`else
  // The simulator follows the line of the first acquire after reset.
  logic  chosen_q;
  line_t chosen_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q      <= 1'b0;
      chosen_line_q <= '0;
    end else if (!chosen_q && acq_fire) begin
      chosen_q      <= 1'b1;
      chosen_line_q <= acq_line;
    end
  end

  assign track_line = chosen_q ? chosen_line_q : acq_line;
`endif

  mshr_idx_t track_mshr_q;

  assign pending_after_done = pending_fills_q - 3'(fill_done_i);
  assign track_last_beat = last_beat && track_open_q && gnt_mshr == track_mshr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_fills_q <= '0;
      track_open_q    <= 1'b0;
      track_filling_q <= 1'b0;
      track_ahead_q   <= '0;
      track_mshr_q    <= '0;
    end else begin
      pending_fills_q <= pending_after_done + 3'(last_beat);
      if (track_filling_q && fill_done_i) begin
        if (track_ahead_q == '0) track_filling_q <= 1'b0;
        else track_ahead_q <= track_ahead_q - 1'b1;
      end
      if (track_last_beat) begin
        track_open_q    <= 1'b0;
        track_filling_q <= 1'b1;
        track_ahead_q   <= pending_after_done;
      end
      if (acq_fire && acq_line == track_line) begin
        track_open_q <= 1'b1;
        track_mshr_q <= acq_mshr;
      end
    end
  end

  // WAKES
  // A wake id is pending from the first load told to wait on it to the fill event that names it.
  logic [WAKE_IDS-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else begin
      if (fill_event_o) pending_q[fill_event_mshr_o] <= 1'b0;
      for (int p = 0; p < LD_PIPES; p++) begin
        if (ld_wait_o[p]) pending_q[ld_mshr_o[p]] <= 1'b1;
      end
    end
  end

  // VICTIM READS
  // An M victim is read out of its way after the eviction that names its entry.
  logic [ENTRY_SLOTS-1:0] read_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_due_q <= '0;
    else begin
      if (victim_read_done_i) read_due_q[victim_read_mshr_i] <= 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (evict_valid_o[slot] && evict_had_o[slot] == MESI_M)
          read_due_q[evict_mshr_o[slot]] <= 1'b1;
      end
    end
  end

  // FILL QUEUE
  // Fills whose last beat was accepted and that have no grant-ack yet, and those accepted by the control
  // pipe and not yet written or passed
  logic [2:0] queued_q;
  logic [2:0] issued_q;
  logic       fill_accept;
  logic       done_q;

  assign fill_accept = fill_valid_o && fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      issued_q <= '0;
      done_q   <= 1'b0;
    end else begin
      queued_q <= queued_q + 3'(last_beat) - 3'(gack_fire);
      if (fill_pass_i) issued_q <= '0;
      else issued_q <= issued_q + 3'(fill_accept) - 3'(fill_done_i);
      done_q <= fill_done_i;
    end
  end

  // ENVIRONMENT
  // The L2 grants only open sources, beat 0 first and beat 1 in the next cycle, with the kind that the
  // acquire asked for and a sink that waits for no grant-ack. The control pipe writes or passes only fills
  // that it accepted, and the write-back buffer reads only victims that were evicted.
  logic     gnt_held_q;
  lcr_gnt_t gnt_last_q;
  logic     beat_0_fire_q;
  logic     gnt_kind_ok;
  logic     gnt_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_held_q    <= 1'b0;
      gnt_last_q    <= '0;
      beat_0_fire_q <= 1'b0;
    end else begin
      gnt_held_q    <= gnt_valid_i && !gnt_ready_o;
      gnt_last_q    <= gnt_i;
      beat_0_fire_q <= gnt_line && !gnt_i.beat;
    end
  end

  assign gnt_kind_ok = own_q[gnt_mshr] ? gnt_i.op == GNT_M : gnt_i.op inside {GNT_S, GNT_E};
  assign gnt_ok = gnt_i.source < SOURCE_W'(MSHR_NUM) && open_q[gnt_mshr] && gnt_kind_ok && !gnt_i.denied &&
      gnt_i.beat == first_beat_q[gnt_mshr] && !gack_due_q[gnt_i.sink];

`ifdef FORMAL
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == reset_seen_q);

  m_gnt_open :
  assume property (@(posedge clk_i) !gnt_valid_i || gnt_ok);
  m_gnt_hold :
  assume property (@(posedge clk_i) !gnt_held_q || (gnt_valid_i && gnt_i == gnt_last_q));
  m_beat_1_next :
  assume property (@(posedge clk_i) !beat_0_fire_q ||
      (gnt_valid_i && gnt_i.beat && gnt_i.source == gnt_last_q.source && gnt_i.op == gnt_last_q.op &&
       gnt_i.sink == gnt_last_q.sink));
  m_sink_small :
  assume property (@(posedge clk_i) gnt_i.sink < SINK_W'(4));

  m_fill_done_issued :
  assume property (@(posedge clk_i) !fill_done_i || issued_q != '0);
  m_fill_pass :
  assume property (@(posedge clk_i) !fill_pass_i || (issued_q != '0 && !fill_done_i && !fill_accept));
  m_victim_read_due :
  assume property (@(posedge clk_i) !victim_read_done_i || read_due_q[victim_read_mshr_i]);
`else
  // The testbench's L2 keeps to the link rules that the proof assumes.
  a_gnt_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_line || gnt_ok);
`endif

  // PROPERTIES
  // No acquire names a line that is in flight in another MSHR or waits for its tag write.
  a_one_mshr_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(acq_fire && acq_line == track_line) || (!track_open_q && !track_filling_q));

  // An acquire takes only a source whose last beat has been accepted, at the latest in this cycle.
  a_source_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !acq_fire || (acq_o.source < SOURCE_W'(MSHR_NUM) && !still_open[acq_mshr]));

  // An MSHR is free in the cycle of its last beat: an entry that waits is offered on a free source then.
  a_mshr_free_at_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(link_up_i && acq_waiting_i && still_open != '1 && !(probe_wait_i && probe_held_o)) || acq_valid_o);

  // Every grant-ack returns a sink whose last beat has been accepted and not yet acknowledged.
  a_gack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gack_fire || gack_due_q[gack_o.sink]);

  // A fill whose tag write is due is offered to the control pipe, and a written fill offers its grant-ack.
  a_tag_write_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(link_up_i && pending_fills_q > issued_q) || fill_valid_o);

  a_gack_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(link_up_i && queued_q > pending_fills_q) || gack_valid_o);

  // Every tag write wakes its loads in the next cycle, and nothing else does.
  a_wake_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_event_o == done_q);

  // COVERS
  // Every MSHR busy with an entry waiting, the fill queue full, and full again after the acquire queue and
  // the fill queue pointers wrapped
  logic [2:0] acquires_q;
  logic [2:0] fills_q;
  logic       wrapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquires_q <= '0;
      fills_q    <= '0;
    end else begin
      if (acq_fire && acquires_q != '1) acquires_q <= acquires_q + 1'b1;
      if (last_beat && fills_q != '1) fills_q <= fills_q + 1'b1;
    end
  end

  assign wrapped = acquires_q > 3'(FILL_DEPTH) && fills_q > 3'(FILL_DEPTH);

  c_mshrs_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_q == '1 && acq_waiting_i);
  c_fill_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queued_q == 3'(FILL_DEPTH));
  c_source_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acq_fire && open_q == '1 && last_beat);
  c_wrapped_fill_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wrapped && queued_q == 3'(FILL_DEPTH));

endmodule
