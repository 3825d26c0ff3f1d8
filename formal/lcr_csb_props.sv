// Store-order, no-loss and progress properties of the committed store buffer.
module lcr_csb_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        wr_valid_i,
    input logic                        wr_ready_o,
    input logic                        wr_barrier_i,
    input logic      [LINE_ADDR_W-1:0] wr_line_i,
    input logic      [ LINE_BYTES-1:0] wr_mask_i,
    input csb_word_t                   wr_word_i,
    input logic                        wr_after_i,

    input logic           drain_valid_o,
    input logic           drain_ready_i,
    input lcr_drain_req_t drain_o,
    input lcr_drain_rsp_t drain_rsp_i,
    input logic           retry_i,

    input logic csb_empty_o,

    // Free line and byte of the proof, taken in the reset cycle (unused in simulation)
    input logic [LINE_ADDR_W-1:0] any_line_i,
    input logic [ LINE_OFF_W-1:0] any_byte_i
);

  localparam int unsigned VERSION_W = 8;
  localparam int unsigned OFFER_BOUND = 2;  // cycles an unparked entry may wait for an offer

  typedef logic [VERSION_W-1:0] version_t;
  typedef logic [CSB_DEPTH-1:0] entry_vec_t;

  // TRACKED BYTE
  // The proof leaves the line and byte free. The simulator tracks the first byte stored after reset.
  logic [LINE_ADDR_W-1:0] track_line;
  logic [ LINE_OFF_W-1:0] track_byte;

`ifdef FORMAL
  logic [LINE_ADDR_W-1:0] any_line_q;
  logic [ LINE_OFF_W-1:0] any_byte_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      any_line_q <= any_line_i;
      any_byte_q <= any_byte_i;
    end
  end

  assign track_line = any_line_q;
  assign track_byte = any_byte_q;
`else
  logic                   chosen_q;
  logic [LINE_ADDR_W-1:0] chosen_line_q;
  logic [ LINE_OFF_W-1:0] chosen_byte_q;
  logic [ LINE_OFF_W-1:0] first_byte;

  always_comb begin
    first_byte = '0;
    for (int i = LINE_BYTES - 1; i >= 0; i--) begin
      if (wr_mask_i[i]) first_byte = LINE_OFF_W'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q      <= 1'b0;
      chosen_line_q <= '0;
      chosen_byte_q <= '0;
    end else if (!chosen_q && wr_valid_i && wr_ready_o && !wr_barrier_i && |wr_mask_i) begin
      chosen_q      <= 1'b1;
      chosen_line_q <= wr_line_i;
      chosen_byte_q <= first_byte;
    end
  end

  assign track_line = chosen_q ? chosen_line_q : wr_line_i;
  assign track_byte = chosen_q ? chosen_byte_q : first_byte;
`endif

  // WRITES OF THE TRACKED BYTE
  logic           store_fire;
  logic           track_write;
  logic     [7:0] write_value;
  version_t       written_q;

  // The simulator stops tracking when the version count is full. The proof never gets there.
  logic           tracking;

  assign tracking    = written_q != '1;
  assign store_fire  = wr_valid_i && wr_ready_o && !wr_barrier_i;
  assign track_write = tracking && store_fire && wr_line_i == track_line && wr_mask_i[track_byte];
  assign write_value = wr_word_i[track_byte[4:0]*8+:8];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= '0;
    else if (track_write) written_q <= written_q + 1'b1;
  end

  // VERSION OF A DRAINED BYTE
  // The proof numbers the writes of the tracked byte through its data, so a drained byte names the write it
  // came from. The simulator keeps the values written and takes the oldest match after the last one drained.
  logic           offer_tracked;
  version_t       offer_version;
  logic     [7:0] offer_value;

  assign offer_tracked = drain_o.line == track_line && drain_o.mask[track_byte];
  assign offer_value   = drain_o.data[track_byte*8+:8];

`ifdef FORMAL
  assign offer_version = offer_value;
`else
  logic [7:0] history[2**VERSION_W];
  version_t done_for_match;

  always_ff @(posedge clk_i) begin
    if (track_write) history[written_q+1'b1] <= write_value;
  end

  always_comb begin
    offer_version = '0;
    for (int v = 2 ** VERSION_W - 1; v > 0; v--) begin
      if (version_t'(v) > done_for_match && version_t'(v) <= written_q && history[v] == offer_value) begin
        offer_version = version_t'(v);
      end
    end
  end
`endif

  // ENTRIES AT THE CACHE
  logic                       accept;
  entry_vec_t                 inflight_q;
  entry_vec_t                 parked_q;
  logic       [CSB_DEPTH-1:0] inflight_tracked_q;
  version_t   [CSB_DEPTH-1:0] inflight_version_q;
  logic                       done;
  logic                       need_m;
  logic                       done_tracked;
  version_t                   done_version;
  version_t                   last_done_q;

  assign accept = drain_valid_o && drain_ready_i;
  assign done = drain_rsp_i.valid && drain_rsp_i.status == DRAIN_DONE;
  assign need_m = drain_rsp_i.valid && drain_rsp_i.status == DRAIN_NEED_M;
  assign done_tracked = done && inflight_tracked_q[drain_rsp_i.csb_idx];
  assign done_version = inflight_version_q[drain_rsp_i.csb_idx];

`ifndef FORMAL
  assign done_for_match = last_done_q;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q         <= '0;
      parked_q           <= '0;
      inflight_tracked_q <= '0;
      last_done_q        <= '0;
      for (int e = 0; e < CSB_DEPTH; e++) inflight_version_q[e] <= '0;
    end else begin
      if (drain_rsp_i.valid) inflight_q[drain_rsp_i.csb_idx] <= 1'b0;
      if (need_m) parked_q[drain_rsp_i.csb_idx] <= 1'b1;
      if (retry_i) parked_q <= '0;
      if (accept) begin
        inflight_q[drain_o.csb_idx]         <= 1'b1;
        inflight_tracked_q[drain_o.csb_idx] <= offer_tracked;
        inflight_version_q[drain_o.csb_idx] <= offer_version;
      end
      if (done_tracked) last_done_q <= done_version;
    end
  end

  // CACHE BOUNDS
  // The cache accepts an offer within READY_BOUND cycles, answers an accepted entry within ANSWER_BOUND, sends
  // the retry of a parked entry within RETRY_BOUND, and answers an entry that it parked once with DRAIN_DONE.
  // The proof assumes these. The simulator checks progress only while the cache kept them.
  localparam int unsigned READY_BOUND = lcr_props_pkg::CSB_READY_BOUND;
  localparam int unsigned ANSWER_BOUND = lcr_props_pkg::CSB_ANSWER_BOUND;
  localparam int unsigned RETRY_BOUND = lcr_props_pkg::CSB_RETRY_BOUND;
  localparam int unsigned DRAIN_BOUND = lcr_props_pkg::CSB_DRAIN_BOUND;

  typedef logic [5:0] wait_t;

  wait_t      ready_wait_q;
  wait_t      retry_wait_q;
  wait_t      answer_wait_q [CSB_DEPTH];
  entry_vec_t parked_once_q;
  logic       cache_late;
  logic       cache_late_q;
  logic       second_need_m;

  assign second_need_m = need_m && parked_once_q[drain_rsp_i.csb_idx];

  always_comb begin
    cache_late = ready_wait_q > wait_t'(READY_BOUND) || retry_wait_q > wait_t'(RETRY_BOUND) || second_need_m;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      cache_late = cache_late || answer_wait_q[e] > wait_t'(ANSWER_BOUND);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q  <= '0;
      retry_wait_q  <= '0;
      parked_once_q <= '0;
      cache_late_q  <= 1'b0;
      for (int e = 0; e < CSB_DEPTH; e++) answer_wait_q[e] <= '0;
    end else begin
      if (!drain_valid_o || drain_ready_i) ready_wait_q <= '0;
      else if (ready_wait_q != '1) ready_wait_q <= ready_wait_q + 1'b1;
      if (parked_q == '0 || retry_i) retry_wait_q <= '0;
      else if (retry_wait_q != '1) retry_wait_q <= retry_wait_q + 1'b1;
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if (!inflight_q[e] || (drain_rsp_i.valid && drain_rsp_i.csb_idx == CSB_IDX_W'(e))) begin
          answer_wait_q[e] <= '0;
        end else if (answer_wait_q[e] != '1) begin
          answer_wait_q[e] <= answer_wait_q[e] + 1'b1;
        end
      end
      if (need_m) parked_once_q[drain_rsp_i.csb_idx] <= 1'b1;
      if (done) parked_once_q[drain_rsp_i.csb_idx] <= 1'b0;
      if (csb_empty_o) cache_late_q <= 1'b0;
      else if (cache_late) cache_late_q <= 1'b1;
    end
  end

  // QUIET CYCLES
  logic [7:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (wr_valid_i || csb_empty_o) quiet_q <= '0;
    else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
  end

  // OFFER WAIT
  logic       offer_stall;
  logic [3:0] stall_cycles_q;

  assign offer_stall = !csb_empty_o && inflight_q == '0 && parked_q == '0 && !drain_valid_o && !wr_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_cycles_q <= '0;
    else if (!offer_stall) stall_cycles_q <= '0;
    else if (stall_cycles_q != '1) stall_cycles_q <= stall_cycles_q + 1'b1;
  end

  // CACHE AND STORE QUEUE
`ifdef FORMAL
  // Reset is asserted in the first cycle only.
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == reset_seen_q);

  // The tracked byte carries its write number.
  m_write_numbered :
  assume property (@(posedge clk_i) !track_write || write_value == written_q + 1'b1);

  // The high half of a split store follows a store at once and never carries a barrier.
  logic last_store_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_store_q <= 1'b0;
    else if (wr_valid_i && (wr_ready_o || wr_barrier_i)) last_store_q <= store_fire && !wr_after_i;
  end
  m_after_follows_store :
  assume property (@(posedge clk_i) !(wr_valid_i && wr_after_i) || (last_store_q && !wr_barrier_i));

  // The cache answers only entries that it accepted and has not answered, with a defined status.
  m_rsp_inflight :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_rsp_i.valid || inflight_q[drain_rsp_i.csb_idx]);
  m_rsp_status :
  assume property (@(posedge clk_i) !drain_rsp_i.valid || done || need_m);
`ifndef LCR_FORMAL_ORDER
  m_cache_bounds :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !cache_late);
`endif
`else
  a_rsp_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_rsp_i.valid || inflight_q[drain_rsp_i.csb_idx]);
  a_rsp_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drain_rsp_i.valid || done || need_m);
`endif

  // PROPERTIES
`ifndef LCR_FORMAL_PROGRESS
  // Each written version of a byte reaches the cache at most once, in write order.
  a_drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !tracking)
      !done_tracked || (done_version > last_done_q && done_version <= written_q));

  // An empty buffer has written the last version of the byte.
  a_drain_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !tracking)
      !csb_empty_o || last_done_q == written_q);

  // An offer holds the bytes of its line only.
  a_offer_version_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !tracking)
      !(accept && offer_tracked) || offer_version != '0);

  // A buffer with nothing at the cache and nothing parked offers an entry within the bound.
  a_offer_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_cycles_q <= OFFER_BOUND);
`endif

  // The buffer is empty at most DRAIN_BOUND cycles after the last write.
`ifndef LCR_FORMAL_ORDER
  a_drain_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csb_empty_o || cache_late_q || quiet_q < DRAIN_BOUND);
`endif

  // COVERS
  // Every entry full, and full again after each entry drained and was written anew
  entry_vec_t drained_after_full_q;
  logic       full_seen_q;
  logic       full;

  assign full = !wr_ready_o && !wr_barrier_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_after_full_q <= '0;
      full_seen_q          <= 1'b0;
    end else begin
      if (done && full_seen_q) drained_after_full_q[drain_rsp_i.csb_idx] <= 1'b1;
      if (full) full_seen_q <= 1'b1;
    end
  end

  c_drain_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !csb_empty_o && quiet_q == DRAIN_BOUND - 1);
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);
  c_reused_then_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && drained_after_full_q == '1);

`ifndef FORMAL
  // REPORT
  final begin
    $display("[%m] tracked line %h byte %0d: %0d versions written, version %0d drained last",
             track_line, track_byte, written_q, last_done_q);
  end
`endif

endmodule
