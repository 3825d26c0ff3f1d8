// Miss path properties of the MSHRs, bound into the testbench.
module lsu_props_mshr
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [LD_PIPES-1:0] ld_wait_o,
    input miss_wake_t [LD_PIPES-1:0] ld_mshr_o,

    input logic      acq_valid_o,
    input logic      acq_ready_i,
    input lcr_acq_t  acq_o,
    input logic      gnt_valid_i,
    input logic      gnt_ready_o,
    input lcr_gnt_t  gnt_i,
    input logic      gack_valid_o,
    input logic      gack_ready_i,
    input lcr_gack_t gack_o,

    input logic       fill_event_o,
    input miss_wake_t fill_event_mshr_o
);

  localparam int unsigned GACK_BOUND = lcr_props_pkg::MSHR_GACK_BOUND;
  localparam int unsigned WAKE_BOUND = lcr_props_pkg::MSHR_WAKE_BOUND;
  localparam int unsigned WAKE_IDS = 2 ** MISS_WAKE_W;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // LINK EVENTS
  logic acq_fire;
  logic gnt_fire;
  logic gack_fire;
  logic gnt_line;
  logic [SOURCE_W-1:0] gnt_source;

  assign acq_fire   = acq_valid_o && acq_ready_i && acq_o.op inside {ACQ_S, ACQ_M};
  assign gnt_fire   = gnt_valid_i && gnt_ready_o;
  assign gnt_line   = gnt_fire && gnt_i.op inside {GNT_S, GNT_E, GNT_M};
  assign gnt_source = gnt_i.source;
  assign gack_fire  = gack_valid_o && gack_ready_i;

  // ACQUIRES IN FLIGHT
  // A source is open from its acquire until the last beat of its grant, which frees the MSHR. The grant then
  // waits for its grant-ack under the sink that the L2 gave it.
  localparam int unsigned SINKS = 2 ** SINK_W;

  logic        [  MSHR_NUM-1:0]                     open_q;
  line_t       [  MSHR_NUM-1:0]                     line_q;
  logic        [  MSHR_NUM-1:0][BEATS_PER_LINE-1:0] beats_q;
  logic        [     SINKS-1:0]                     gack_due_q;
  int unsigned                                      gack_wait_q[SINKS];
  logic        [  MSHR_NUM-1:0]                     line_open;
  logic                                             last_beat;
  logic        [MSHR_IDX_W-1:0]                     gnt_mshr;
  logic        [MSHR_IDX_W-1:0]                     acq_mshr;

  assign gnt_mshr  = gnt_source[MSHR_IDX_W-1:0];
  assign acq_mshr  = acq_o.source[MSHR_IDX_W-1:0];
  assign last_beat = gnt_line && (beats_q[gnt_mshr] | (BEATS_PER_LINE'(1) << gnt_i.beat)) == '1;

  // A queued miss may take an MSHR in the cycle of its last beat.
  logic [MSHR_NUM-1:0] still_open;

  always_comb begin
    still_open = open_q;
    if (last_beat) still_open[gnt_mshr] = 1'b0;
    for (int s = 0; s < MSHR_NUM; s++) begin
      line_open[s] = still_open[s] && line_q[s] == acq_o.addr[PA_W-1:LINE_OFF_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      line_q     <= '0;
      beats_q    <= '0;
      gack_due_q <= '0;
      for (int k = 0; k < SINKS; k++) gack_wait_q[k] <= 0;
    end else begin
      for (int k = 0; k < SINKS; k++) gack_wait_q[k] <= gack_due_q[k] ? gack_wait_q[k] + 1 : 0;
      if (gack_fire) gack_due_q[gack_o.sink] <= 1'b0;
      if (gnt_line && gnt_source < SOURCE_W'(MSHR_NUM)) begin
        beats_q[gnt_mshr][gnt_i.beat] <= 1'b1;
        if (last_beat) begin
          open_q[gnt_mshr]       <= 1'b0;
          beats_q[gnt_mshr]      <= '0;
          gack_due_q[gnt_i.sink] <= 1'b1;
        end
      end
      if (acq_fire && acq_o.source < SOURCE_W'(MSHR_NUM)) begin
        open_q[acq_mshr] <= 1'b1;
        line_q[acq_mshr] <= acq_o.addr[PA_W-1:LINE_OFF_W];
      end
    end
  end

  // One acquire at a time for a line, and a source only once the grant of its last acquire is complete
  p_one_acquire_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acq_fire |-> line_open == '0);

  p_source_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_fire |-> acq_o.source < SOURCE_W'(MSHR_NUM) && !still_open[acq_mshr]);

  // Each beat of a grant arrives once, for an open acquire
  p_grant_for_acquire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gnt_line |-> gnt_source < SOURCE_W'(MSHR_NUM) && open_q[gnt_mshr] && !beats_q[gnt_mshr][gnt_i.beat]);

  // Exactly one grant-ack a grant, after its last beat and within the bound
  p_gack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gack_fire |-> gack_due_q[gack_o.sink]);

  for (genvar k = 0; k < SINKS; k++) begin : g_sink
    p_gack_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        last_beat && gnt_i.sink == SINK_W'(k) |-> ##[1:GACK_BOUND] gack_fire && gack_o.sink == SINK_W'(k));
  end

  // WAKES
  // Every load that waits on a wake id sees a fill event with that id within the bound.
  logic        [WAKE_IDS-1:0] pending_q;
  int unsigned                pending_age_q[WAKE_IDS];
  int unsigned                waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      waits_q   <= 0;
      for (int w = 0; w < WAKE_IDS; w++) pending_age_q[w] <= 0;
    end else begin
      for (int w = 0; w < WAKE_IDS; w++) begin
        pending_age_q[w] <= pending_q[w] ? pending_age_q[w] + 1 : 0;
      end
      for (int p = 0; p < LD_PIPES; p++) begin
        if (ld_wait_o[p]) begin
          pending_q[ld_mshr_o[p]] <= 1'b1;
          waits_q <= waits_q + 1;
        end
      end
      if (fill_event_o) pending_q[fill_event_mshr_o] <= 1'b0;
    end
  end

  for (genvar w = 0; w < WAKE_IDS; w++) begin : g_wake
    p_fill_wakes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_age_q[w] <= WAKE_BOUND);
  end

  // REPORT
  int unsigned acquires_q;
  int unsigned gack_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquires_q <= 0;
      gack_max_q <= 0;
    end else begin
      if (acq_fire) acquires_q <= acquires_q + 1;
      for (int k = 0; k < SINKS; k++) begin
        if (gack_wait_q[k] > gack_max_q) gack_max_q <= gack_wait_q[k];
      end
    end
  end

  final
    $display(
        "[%m] %0d acquires, %0d load waits, longest wait for a grant-ack after the last beat %0d cycles",
        acquires_q,
        waits_q,
        gack_max_q
    );

endmodule

bind lcr_dc_mshr lsu_props_mshr u_lsu_props_mshr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ld_wait_o        (ld_wait_o),
    .ld_mshr_o        (ld_mshr_o),
    .acq_valid_o      (acq_valid_o),
    .acq_ready_i      (acq_ready_i),
    .acq_o            (acq_o),
    .gnt_valid_i      (gnt_valid_i),
    .gnt_ready_o      (gnt_ready_o),
    .gnt_i            (gnt_i),
    .gack_valid_o     (gack_valid_o),
    .gack_ready_i     (gack_ready_i),
    .gack_o           (gack_o),
    .fill_event_o     (fill_event_o),
    .fill_event_mshr_o(fill_event_mshr_o)
);
