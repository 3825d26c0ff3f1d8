// Page-table walks in flight for the data TLB.
module lcr_dtlb_walk
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MISSES
    input  logic     [TLB_PORTS-1:0]            need_i,
    input  logic     [TLB_PORTS-1:0][VPN_W-1:0] vpn_i,
    input  logic     [   ASID_W-1:0]            asid_i,
    input  logic                                sv48_i,
    output walk_id_t [TLB_PORTS-1:0]            walk_id_o,
    output logic     [TLB_PORTS-1:0]            retry_o,
    output logic     [TLB_PORTS-1:0]            full_o,

    // SFENCE.VMA
    input logic stale_all_i,

    // WALKER
    output logic          walk_req_valid_o,
    input  logic          walk_req_ready_i,
    output lcr_walk_req_t walk_req_o,
    input  logic          walk_rsp_valid_i,
    input  lcr_walk_rsp_t walk_rsp_i,

    // FILL
    output logic                    fill_valid_o,
    output logic       [ VPN_W-1:0] fill_vpn_o,
    output logic       [ASID_W-1:0] fill_asid_o,
    output logic                    fill_sv48_o,
    output xword_t                  fill_pte_o,
    output lcr_level_e              fill_level_o,
    output logic                    fill_page_fault_o,
    output logic                    fill_access_fault_o,

    output lcr_walk_done_t walk_done_o
);

  `include "lcr_assert.svh"

  localparam int unsigned PORT_W = $clog2(TLB_PORTS);
  localparam int unsigned COUNT_W = WALK_ID_W + 1;

  // A load records its walk id in L3, two cycles after its lookup in L1. The done pulse trails the
  // fill by this much so that a load merged in the fill cycle has recorded its wait before the wake.
  localparam int unsigned DONE_DELAY = 2;

  typedef logic [PORT_W-1:0] port_idx_t;

  // SLOTS
  logic           [     WALKS-1:0]             busy_q;
  logic           [     WALKS-1:0]             busy_d;
  logic           [     WALKS-1:0]             stale_q;
  logic           [     WALKS-1:0]             stale_d;
  logic           [     WALKS-1:0][ VPN_W-1:0] slot_vpn_q;
  logic           [     WALKS-1:0][ASID_W-1:0] slot_asid_q;
  logic           [     WALKS-1:0]             slot_sv48_q;

  // REQUEST QUEUE
  walk_id_t       [     WALKS-1:0]             queue_q;
  walk_id_t                                    queue_head_q;
  walk_id_t                                    queue_tail_q;
  logic           [   COUNT_W-1:0]             queue_count_q;
  logic                                        queue_push;
  logic                                        queue_pop;

  // RESPONSE AND DONE
  logic                                        rsp_valid_q;
  lcr_walk_rsp_t                               rsp_q;
  lcr_walk_done_t [DONE_DELAY-1:0]             done_q;

  // ALLOCATION
  logic           [ TLB_PORTS-1:0][ WALKS-1:0] slot_match;
  logic           [ TLB_PORTS-1:0]             merge;
  walk_id_t       [ TLB_PORTS-1:0]             merge_id;
  logic           [ TLB_PORTS-1:0]             fresh;
  logic                                        any_free;
  walk_id_t                                    free_id;
  logic                                        winner_found;
  port_idx_t                                   winner;
  logic           [ 2**PORT_W-1:0]             fresh_pad;
  logic           [ 2**PORT_W-1:0][ VPN_W-1:0] vpn_pad;
  logic                                        allocate;
  port_idx_t                                   rotate_q;
  port_idx_t                                   rotate_d;

  // MERGE
  for (genvar port = 0; port < TLB_PORTS; port++) begin : g_merge
    for (genvar slot = 0; slot < WALKS; slot++) begin : g_slot
      assign slot_match[port][slot] = busy_q[slot] && !stale_q[slot] &&
          slot_vpn_q[slot] == vpn_i[port] && slot_asid_q[slot] == asid_i;
    end

    always_comb begin
      merge_id[port] = '0;
      for (int slot = 0; slot < WALKS; slot++) begin
        if (slot_match[port][slot]) begin
          merge_id[port] = walk_id_t'(slot);
        end
      end
    end

    assign merge[port] = |slot_match[port];
    assign fresh[port] = need_i[port] && !merge[port];
  end

  // FREE SLOT
  always_comb begin
    free_id = '0;
    for (int slot = WALKS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_id = walk_id_t'(slot);
      end
    end
  end

  assign any_free = !(&busy_q);

  // ROUND-ROBIN PORT PICK
  // Copies padded to a power of two keep every index by port inside its array.
  always_comb begin
    fresh_pad = '0;
    vpn_pad   = '0;
    for (int unsigned port = 0; port < TLB_PORTS; port++) begin
      fresh_pad[port] = fresh[port];
      vpn_pad[port]   = vpn_i[port];
    end
  end

  always_comb begin
    winner_found = 1'b0;
    winner = rotate_q;
    for (int offset = 0; offset < TLB_PORTS; offset++) begin
      int unsigned candidate;
      candidate = int'(rotate_q) + offset;
      if (candidate >= TLB_PORTS) begin
        candidate -= TLB_PORTS;
      end
      if (!winner_found && fresh_pad[port_idx_t'(candidate)]) begin
        winner_found = 1'b1;
        winner = port_idx_t'(candidate);
      end
    end
  end

  assign allocate = winner_found && any_free;

  always_comb begin
    rotate_d = rotate_q;
    if (allocate) begin
      rotate_d = (int'(winner) == TLB_PORTS - 1) ? '0 : winner + port_idx_t'(1);
    end
  end

  // PORT ANSWERS
  for (genvar port = 0; port < TLB_PORTS; port++) begin : g_answer
    assign walk_id_o[port] = merge[port] ? merge_id[port] : free_id;
    assign full_o[port] = fresh[port] && !any_free;
    assign retry_o[port] = fresh[port] && any_free && vpn_i[port] != vpn_pad[winner];
  end

  // SLOT UPDATE
  always_comb begin
    busy_d  = busy_q;
    stale_d = stale_q;

    if (stale_all_i) begin
      stale_d = stale_q | busy_q;
    end

    if (rsp_valid_q) begin
      busy_d[rsp_q.id]  = 1'b0;
      stale_d[rsp_q.id] = 1'b0;
    end

    if (allocate) begin
      busy_d[free_id]  = 1'b1;
      stale_d[free_id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      stale_q  <= '0;
      rotate_q <= '0;
    end else begin
      busy_q   <= busy_d;
      stale_q  <= stale_d;
      rotate_q <= rotate_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      slot_vpn_q[free_id]  <= vpn_pad[winner];
      slot_asid_q[free_id] <= asid_i;
      slot_sv48_q[free_id] <= sv48_i;
    end
  end

  // REQUEST QUEUE
  // Every busy slot is queued at most once, so the queue cannot overflow.
  assign queue_push = allocate;
  assign queue_pop  = walk_req_valid_o && walk_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + walk_id_t'(1);
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + walk_id_t'(1);
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + COUNT_W'(1);
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= free_id;
    end
  end

  assign walk_req_valid_o = queue_count_q != '0;
  assign walk_req_o.id = queue_q[queue_head_q];
  assign walk_req_o.vpn = slot_vpn_q[queue_q[queue_head_q]];

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      done_q      <= '0;
    end else begin
      rsp_valid_q <= walk_rsp_valid_i;
      done_q[0]   <= '{valid: rsp_valid_q, id: rsp_q.id};
      for (int stage = 1; stage < DONE_DELAY; stage++) begin
        done_q[stage] <= done_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_rsp_valid_i) begin
      rsp_q <= walk_rsp_i;
    end
  end

  // A fence in the fill cycle also turns the response stale.
  assign fill_valid_o = rsp_valid_q && !stale_q[rsp_q.id] && !stale_all_i;
  assign fill_vpn_o = slot_vpn_q[rsp_q.id];
  assign fill_asid_o = slot_asid_q[rsp_q.id];
  assign fill_sv48_o = slot_sv48_q[rsp_q.id];
  assign fill_pte_o = rsp_q.pte;
  assign fill_level_o = rsp_q.level;
  assign fill_page_fault_o = rsp_q.page_fault;
  assign fill_access_fault_o = rsp_q.access_fault;

  assign walk_done_o = done_q[DONE_DELAY-1];

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic [WALKS-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      if (queue_pop) begin
        sent_q[walk_req_o.id] <= 1'b1;
      end
      if (rsp_valid_q) begin
        sent_q[rsp_q.id] <= 1'b0;
      end
    end
  end

  `LCR_ASSERT(
      a_rsp_sent,
      walk_rsp_valid_i |-> sent_q[walk_rsp_i.id] && !(rsp_valid_q && rsp_q.id == walk_rsp_i.id))
  `LCR_ASSERT(a_rsp_busy, rsp_valid_q |-> busy_q[rsp_q.id])
  `LCR_ASSERT(a_queue_count, queue_count_q <= COUNT_W'(WALKS))
  `LCR_ASSERT(a_queue_no_overflow, queue_push |-> queue_count_q < COUNT_W'(WALKS) || queue_pop)
  `LCR_ASSERT(a_queue_head_busy,
              walk_req_valid_o |-> busy_q[walk_req_o.id] && !sent_q[walk_req_o.id])
  `LCR_ASSERT(a_alloc_free, allocate |-> !busy_q[free_id])
  `LCR_ASSERT(a_stale_busy, (stale_q & ~busy_q) == '0)
`endif

  `LCR_ASSERT_HANDSHAKE(a_walk_req, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `LCR_ASSERT_KNOWN(a_walk_req_valid_known, walk_req_valid_o)
  `LCR_ASSERT_KNOWN(a_walk_req_known, !walk_req_valid_o || !$isunknown(walk_req_o))
  `LCR_ASSERT_KNOWN(a_walk_done_known, walk_done_o.valid ? walk_done_o : '0)
  `LCR_ASSERT_KNOWN(a_walk_rsp_valid_known, walk_rsp_valid_i)

  for (genvar port = 0; port < TLB_PORTS; port++) begin : g_port_checks
    `LCR_ASSERT_ONEHOT0(a_one_merge, slot_match[port])
    `LCR_ASSERT(a_one_outcome, need_i[port] |-> $onehot0({retry_o[port], full_o[port]}))
  end

  for (genvar slot = 0; slot < WALKS; slot++) begin : g_slot_checks
    for (genvar other = slot + 1; other < WALKS; other++) begin : g_other
      `LCR_ASSERT(a_one_live_walk_per_vpn,
                  !(busy_q[slot] && !stale_q[slot] && busy_q[other] && !stale_q[other] &&
                    slot_vpn_q[slot] == slot_vpn_q[other] && slot_asid_q[slot] == slot_asid_q[other]))
    end
  end

  `LCR_COVER(c_merge_in_flight, |(need_i & merge))
  `LCR_COVER(c_merge_same_cycle, allocate && $countones(need_i & ~merge & ~retry_o) > 1)
  `LCR_COVER(c_retry, |retry_o)
  `LCR_COVER(c_full, |full_o)
  `LCR_COVER(c_four_busy, &busy_q)
  `LCR_COVER(c_stale_response, rsp_valid_q && stale_q[rsp_q.id])
  `LCR_COVER(c_fence_on_fill, rsp_valid_q && stale_all_i)
  `LCR_COVER(c_req_stall, walk_req_valid_o && !walk_req_ready_i)

endmodule
