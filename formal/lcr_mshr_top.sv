// Proof harness of the miss path with its properties.
module lcr_mshr_top
  import lcr_pkg::*;
#(
    localparam int unsigned VICTIM_PORTS = LD_PIPES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [    LD_PIPES-1:0]      ld_miss_i,
    input logic      [    LD_PIPES-1:0][1:0] ld_line_i,
    input logic                              miss_valid_i,
    input logic      [             1:0]      miss_line_i,
    input logic                              miss_shared_i,
    input logic                              miss_way_i,
    input logic                              miss_way_free_i,
    input logic      [VICTIM_PORTS-1:0][1:0] alloc_block_i,
    input logic      [VICTIM_PORTS-1:0]      victim_valid_i,
    input logic      [VICTIM_PORTS-1:0]      victim_way_i,
    input lcr_mesi_e [VICTIM_PORTS-1:0]      victim_state_i,
    input logic      [VICTIM_PORTS-1:0]      victim_tag_i,
    input logic      [VICTIM_PORTS-1:0]      release_hit_i,
    input logic      [             1:0]      evict_slot_ok_i,
    input logic      [             1:0]      evict_buf_ok_i,
    input logic                              victim_read_done_i,
    input miss_idx_t                         victim_read_mshr_i,

    input logic                       acq_ready_i,
    input logic                       gnt_valid_i,
    input lcr_gnt_op_e                gnt_op_i,
    input logic        [SOURCE_W-1:0] gnt_source_i,
    input logic        [  SINK_W-1:0] gnt_sink_i,
    input logic                       gnt_beat_i,
    input logic                       gnt_denied_i,
    input logic                       gack_ready_i,

    input logic fill_ready_i,
    input logic fill_done_i,
    input logic fill_pass_i,
    input logic probe_wait_i,

    input logic [1:0] any_line_i
);

  // Lines differ in one set bit and one tag bit, which gives two sets of two lines. The miss path only
  // compares whole lines and sets, and two ways per set are enough for its reservations.
  function automatic logic [LINE_ADDR_W-1:0] to_line(logic [1:0] value);
    return LINE_ADDR_W'({value[1], {(SET_W - 1) {1'b0}}, value[0]});
  endfunction

  logic     [    LD_PIPES-1:0][LINE_ADDR_W-1:0] ld_line;
  logic     [VICTIM_PORTS-1:0][       WAYS-1:0] alloc_block;
  logic     [VICTIM_PORTS-1:0][      WAY_W-1:0] victim_way;
  logic     [VICTIM_PORTS-1:0][      TAG_W-1:0] victim_tag;
  lcr_gnt_t                                     gnt;

  // The free line inputs are the lines of the next cycle, as the unit's early compares expect them, and the
  // lines of the cycle come from their registers.
  logic [LD_PIPES-1:0][1:0] ld_line_q;
  logic [1:0] miss_line_q;
  logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] next_line;

  always_ff @(posedge clk_i) begin
    ld_line_q   <= ld_line_i;
    miss_line_q <= miss_line_i;
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
    assign ld_line[pipe]   = to_line(ld_line_q[pipe]);
    assign next_line[pipe] = to_line(ld_line_i[pipe]);
  end
  assign next_line[LD_PIPES] = to_line(miss_line_i);

  for (genvar port = 0; port < VICTIM_PORTS; port++) begin : g_port
    assign alloc_block[port] = WAYS'(alloc_block_i[port]);
    assign victim_way[port]  = WAY_W'(victim_way_i[port]);
    assign victim_tag[port]  = TAG_W'(victim_tag_i[port]);
  end

  // Beat data only reaches the data write, so it is left at zero.
  always_comb begin
    gnt        = '0;
    gnt.op     = gnt_op_i;
    gnt.source = gnt_source_i;
    gnt.sink   = gnt_sink_i;
    gnt.beat   = gnt_beat_i;
    gnt.denied = gnt_denied_i;
  end

  logic       [LD_PIPES-1:0] ld_wait_v;
  miss_wake_t [LD_PIPES-1:0] ld_mshr;
  logic       [         1:0] evict_valid;
  lcr_mesi_e  [         1:0] evict_had;
  miss_idx_t  [         1:0] evict_mshr;
  logic                      acq_valid;
  lcr_acq_t                  acq;
  logic                      gnt_ready;
  logic                      gack_valid;
  lcr_gack_t                 gack;
  logic                      fill_valid;
  logic                      probe_held;
  logic                      fill_event;
  miss_wake_t                fill_event_mshr;

  lcr_dc_mshr u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (1'b1),
      .ld_miss_i         (ld_miss_i),
      .ld_line_i         (ld_line),
      .ld_wait_o         (ld_wait_v),
      .ld_mshr_o         (ld_mshr),
      .ld_full_o         (),
      .ld_busy_o         (),
      .miss_valid_i      (miss_valid_i),
      .next_line_i       (next_line),
      .miss_line_i       (to_line(miss_line_q)),
      .miss_shared_i     (miss_shared_i),
      .miss_way_i        (WAY_W'(miss_way_i)),
      .miss_way_free_i   (miss_way_free_i),
      .query_set_i       ('0),
      .reserved_o        (),
      .upgrade_line_i    ('0),
      .upgrade_reserved_o(),
      .alloc_block_i     (alloc_block),
      .victim_valid_i    (victim_valid_i),
      .victim_way_i      (victim_way),
      .victim_state_i    (victim_state_i),
      .victim_tag_i      (victim_tag),
      .release_hit_i     (release_hit_i),
      .evict_slot_ok_i   (evict_slot_ok_i),
      .evict_buf_ok_i    (evict_buf_ok_i),
      .evict_valid_o     (evict_valid),
      .evict_line_o      (),
      .evict_had_o       (evict_had),
      .evict_way_o       (),
      .evict_mshr_o      (evict_mshr),
      .victim_read_done_i(victim_read_done_i),
      .victim_read_mshr_i(victim_read_mshr_i),
      .acq_valid_o       (acq_valid),
      .acq_ready_i       (acq_ready_i),
      .acq_o             (acq),
      .gnt_valid_i       (gnt_valid_i),
      .gnt_ready_o       (gnt_ready),
      .gnt_i             (gnt),
      .gack_valid_o      (gack_valid),
      .gack_ready_i      (gack_ready_i),
      .gack_o            (gack),
      .fill_wr_valid_o   (),
      .fill_wr_set_o     (),
      .fill_wr_way_o     (),
      .fill_wr_beat_o    (),
      .fill_wr_data_o    (),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready_i),
      .fill_line_o       (),
      .fill_way_o        (),
      .fill_state_o      (),
      .fill_repair_o     (),
      .fill_done_i       (fill_done_i),
      .fill_pass_i       (fill_pass_i),
      .load_hit_i        ('0),
      .load_hit_set_i    ('0),
      .load_hit_way_i    ('0),
      .drain_hit_i       (1'b0),
      .drain_hit_set_i   ('0),
      .drain_hit_way_i   ('0),
      .way_drop_i        (1'b0),
      .way_drop_set_i    ('0),
      .way_drop_way_i    ('0),
      .load_leave_i      ('0),
      .load_lq_i         ('0),
      .lq_kill_i         ('0),
      .probe_wait_i      (probe_wait_i),
      .probe_line_i      ('0),
      .probe_held_o      (probe_held),
      .probe_held_drain_o(),
      .probe_held_loads_o(),
      .probe_held_way_o  (),
      .hold_end_o        (),
      .mshr_free_o       (),
      .miss_retry_o      (),
      .fill_event_o      (fill_event),
      .fill_event_mshr_o (fill_event_mshr)
  );

  lcr_mshr_props u_mshr_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (1'b1),
      .ld_wait_o         (ld_wait_v),
      .ld_mshr_o         (ld_mshr),
      .evict_valid_o     (evict_valid),
      .evict_had_o       (evict_had),
      .evict_mshr_o      (evict_mshr),
      .victim_read_done_i(victim_read_done_i),
      .victim_read_mshr_i(victim_read_mshr_i),
      .acq_valid_o       (acq_valid),
      .acq_ready_i       (acq_ready_i),
      .acq_o             (acq),
      .gnt_valid_i       (gnt_valid_i),
      .gnt_ready_o       (gnt_ready),
      .gnt_i             (gnt),
      .gack_valid_o      (gack_valid),
      .gack_ready_i      (gack_ready_i),
      .gack_o            (gack),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready_i),
      .fill_done_i       (fill_done_i),
      .fill_pass_i       (fill_pass_i),
      .probe_wait_i      (probe_wait_i),
      .probe_held_o      (probe_held),
      .fill_event_o      (fill_event),
      .fill_event_mshr_o (fill_event_mshr),
      .acq_waiting_i     (u_mshr.acq_count_q != '0),
      .any_line_i        (to_line(any_line_i))
  );

  // INVARIANTS
  // Facts of the miss path that make the properties inductive. They are proved with them and read the
  // unit's state by name, so they stay in this harness.
  localparam int unsigned ENTRIES = MISS_ENTRIES;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned ACQ_DEPTH = 2 ** MISS_IDX_W;

  logic [LINE_ADDR_W-1:0] entry_line[ENTRIES];
  logic [LINE_ADDR_W-1:0] fill_line[FILL_DEPTH];
  logic [SINK_W-1:0] fill_sink[FILL_DEPTH];
  logic [FILL_DEPTH-1:0] unwritten;
  logic [FILL_DEPTH-1:0] track_slot;
  miss_idx_t queued[ACQ_DEPTH];
  logic [ACQ_DEPTH-1:0] queue_live;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_line
    assign entry_line[e] = u_mshr.entry_q[e].line;
  end

  for (genvar f = 0; f < FILL_DEPTH; f++) begin : g_fill_line
    assign fill_line[f] = u_mshr.u_fill.fill_q[f].line;
    assign fill_sink[f] = u_mshr.u_fill.fill_q[f].sink;
    assign unwritten[f] = u_mshr.u_fill.fill_valid_q[f] && !u_mshr.u_fill.fill_written_q[f];
    assign track_slot[f] = 2'(u_mshr.u_fill.fill_done_q + u_mshr_props.track_ahead_q[1:0]) == 2'(f);
  end

  logic [2**MISS_WAKE_W-1:0] wake_live;

  always_comb begin
    for (int w = 0; w < 2 ** MISS_WAKE_W; w++) begin
      wake_live[w] = u_mshr.u_fill.fill_event_q && u_mshr.u_fill.fill_event_mshr_q == miss_wake_t'(w);
      for (int e = 0; e < ENTRIES; e++) begin
        wake_live[w] = wake_live[w] ||
            (u_mshr.valid_q[e] && miss_wake_t'({u_mshr.gen_q[e], miss_idx_t'(e)}) == miss_wake_t'(w));
      end
      for (int f = 0; f < FILL_DEPTH; f++) begin
        wake_live[w] = wake_live[w] || (unwritten[f] && u_mshr.u_fill.fill_q[f].wake == miss_wake_t'(w));
      end
    end
  end

  for (genvar k = 0; k < ACQ_DEPTH; k++) begin : g_queued
    assign queued[k] = u_mshr.acq_fifo_q[2'(u_mshr.acq_head_q+2'(k))];
    assign queue_live[k] = 3'(k) < u_mshr.acq_count_q;
  end

  always_comb begin
    if (rst_ni) begin
      a_inv_sources : assert (u_mshr_props.open_q == u_mshr.source_busy_q);
      a_inv_count :
      assert ($countones(
          u_mshr.valid_q
      ) == $countones(
          u_mshr.source_busy_q
      ) + 32'(u_mshr.acq_count_q));
      a_inv_pending : assert (32'(u_mshr_props.pending_fills_q) == $countones(unwritten));
      a_inv_queued :
      assert ($countones(u_mshr.u_fill.fill_valid_q) == 32'(u_mshr.u_fill.fill_count_q));
      a_inv_sinks :
      assert ($countones(u_mshr.u_fill.fill_valid_q) == $countones(u_mshr_props.gack_due_q));
      a_inv_track_ahead :
      assert (!u_mshr_props.track_filling_q || u_mshr_props.track_ahead_q < u_mshr_props.pending_fills_q);

      for (int s = 0; s < MSHR_NUM; s++) begin
        if (u_mshr.source_busy_q[s]) begin
          assert (u_mshr.source_entry_q[s] < miss_idx_t'(ENTRIES) && u_mshr.valid_q[u_mshr.source_entry_q[s]]);
          assert (u_mshr_props.first_beat_q[s] == u_mshr.entry_q[u_mshr.source_entry_q[s]].beat);
          assert (u_mshr_props.own_q[s] == u_mshr.entry_q[u_mshr.source_entry_q[s]].own);
          for (int t = s + 1; t < MSHR_NUM; t++) begin
            if (u_mshr.source_busy_q[t]) begin
              assert (u_mshr.source_entry_q[s] != u_mshr.source_entry_q[t]);
            end
          end
          for (int k = 0; k < ACQ_DEPTH; k++) begin
            if (queue_live[k]) begin
              assert (queued[k] != u_mshr.source_entry_q[s]);
            end
          end
        end
      end

      for (int k = 0; k < ACQ_DEPTH; k++) begin
        if (queue_live[k]) begin
          assert (queued[k] < miss_idx_t'(ENTRIES) && u_mshr.valid_q[queued[k]]);
          assert (!u_mshr.entry_q[queued[k]].beat);
          for (int j = k + 1; j < ACQ_DEPTH; j++) begin
            if (queue_live[j]) begin
              assert (queued[k] != queued[j]);
            end
          end
        end
      end

      for (int e = 0; e < ENTRIES; e++) begin
        if (u_mshr.valid_q[e]) begin
          for (int d = e + 1; d < ENTRIES; d++) begin
            if (u_mshr.valid_q[d]) begin
              assert (entry_line[e] != entry_line[d]);
            end
          end
          for (int f = 0; f < FILL_DEPTH; f++) begin
            if (unwritten[f]) begin
              assert (entry_line[e] != fill_line[f]);
            end
          end
        end
      end

      for (int f = 0; f < FILL_DEPTH; f++) begin
        if (u_mshr.u_fill.fill_valid_q[f]) begin
          assert (u_mshr_props.gack_due_q[fill_sink[f]]);
          assert (!u_mshr.u_fill.fill_written_q[f] || u_mshr.u_fill.fill_issued_q[f]);
          for (int g = f + 1; g < FILL_DEPTH; g++) begin
            if (u_mshr.u_fill.fill_valid_q[g]) begin
              assert (fill_sink[f] != fill_sink[g]);
            end
          end
        end
        if (u_mshr_props.track_filling_q && track_slot[f]) begin
          assert (unwritten[f] && fill_line[f] == u_mshr_props.track_line);
        end
      end

      if (u_mshr_props.track_open_q) begin
        assert (u_mshr.source_busy_q[u_mshr_props.track_mshr_q]);
        assert (u_mshr.entry_q[u_mshr.source_entry_q[u_mshr_props.track_mshr_q]].line == u_mshr_props.track_line);
      end
      for (int i = 0; i < FILL_DEPTH; i++) begin
        assert (unwritten[2'(u_mshr.u_fill.fill_done_q+2'(i))] == (3'(i) < u_mshr_props.pending_fills_q));
      end
      // Both rings hold their entries between head and tail, written fills first.
      a_inv_acq_tail : assert (u_mshr.acq_tail_q == 2'(u_mshr.acq_head_q + 2'(u_mshr.acq_count_q)));
      a_inv_acq_count : assert (u_mshr.acq_count_q <= 3'(ENTRIES));
      a_inv_fill_tail :
      assert (u_mshr.u_fill.fill_tail_q == 2'(u_mshr.u_fill.fill_head_q + 2'(u_mshr.u_fill.fill_count_q)));
      a_inv_fill_count : assert (u_mshr.u_fill.fill_count_q <= 3'(FILL_DEPTH));
      a_inv_fill_pending : assert (u_mshr_props.pending_fills_q <= 3'(u_mshr.u_fill.fill_count_q));
      a_inv_fill_done :
      assert (u_mshr.u_fill.fill_done_q == 2'(u_mshr.u_fill.fill_head_q + 2'(u_mshr.u_fill.fill_count_q) -
          2'(u_mshr_props.pending_fills_q)));
      a_inv_issued : assert (u_mshr_props.issued_q <= u_mshr_props.pending_fills_q);
      a_inv_issue_ptr :
      assert (u_mshr.u_fill.fill_issue_q == 2'(u_mshr.u_fill.fill_done_q + 2'(u_mshr_props.issued_q)));
      for (int i = 0; i < FILL_DEPTH; i++) begin
        assert (u_mshr.u_fill.fill_valid_q[2'(u_mshr.u_fill.fill_head_q+2'(i))] ==
            (3'(i) < 3'(u_mshr.u_fill.fill_count_q)));
        assert (!unwritten[2'(u_mshr.u_fill.fill_done_q+2'(i))] ||
            u_mshr.u_fill.fill_issued_q[2'(u_mshr.u_fill.fill_done_q+2'(i))] == (3'(i) < u_mshr_props.issued_q));
      end
      a_inv_offer_held :
      assert (!u_mshr.offer_held_q || (u_mshr.acq_count_q != '0 && !u_mshr.source_busy_q[u_mshr.offer_source_q]));
      a_inv_queued_count : assert (u_mshr_props.queued_q == 3'(u_mshr.u_fill.fill_count_q));
      for (int i = 0; i < FILL_DEPTH; i++) begin
        assert (!(3'(i) < u_mshr_props.queued_q - u_mshr_props.pending_fills_q) ||
            u_mshr.u_fill.fill_written_q[2'(u_mshr.u_fill.fill_head_q+2'(i))]);
      end
      a_inv_event : assert (u_mshr.u_fill.fill_event_q == u_mshr_props.done_q);

      // Every wake id that a load waits on belongs to a live entry, to a fill whose tag is not yet
      // written, or to the fill event of this cycle.
      for (int w = 0; w < 2 ** MISS_WAKE_W; w++) begin
        assert (!u_mshr_props.pending_q[w] || wake_live[w]);
      end
      a_inv_track_once : assert (!(u_mshr_props.track_open_q && u_mshr_props.track_filling_q));
    end
  end

endmodule
