// Fully associative data TLB with three lookup ports.
module lcr_dtlb
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lcr_csr_t csr_i,

    // LOOKUP
    input  lcr_tlb_req_t [TLB_PORTS-1:0] req_i,
    output lcr_tlb_rsp_t [TLB_PORTS-1:0] rsp_o,

    // WALKER
    output logic           walk_req_valid_o,
    input  logic           walk_req_ready_i,
    output lcr_walk_req_t  walk_req_o,
    input  logic           walk_rsp_valid_i,
    input  lcr_walk_rsp_t  walk_rsp_i,
    output lcr_walk_done_t walk_done_o,

    // SFENCE.VMA
    input  logic        sfence_valid_i,
    input  lcr_sfence_t sfence_i,
    input  logic        stores_drained_i,
    output logic        sfence_done_o
);

  `include "lcr_assert.svh"

  localparam int unsigned ENTRY_IDX_W = $clog2(DTLB_ENTRIES);
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned SV39_VA_MSB = 38;
  localparam int unsigned SV48_VA_MSB = 47;

  // VPN fields, one per page-table level
  localparam int unsigned VPN_PART_W = 9;
  localparam int unsigned VPN_2M_LO = VPN_PART_W;
  localparam int unsigned VPN_1G_LO = 2 * VPN_PART_W;
  localparam int unsigned VPN_512G_LO = 3 * VPN_PART_W;

  // PTE fields above the flags
  localparam int unsigned PTE_PPN_HI = PTE_PPN_LO + PPN_W - 1;
  localparam int unsigned PTE_RSVD_LO = PTE_PPN_HI + 1;

  typedef logic [ENTRY_IDX_W-1:0] entry_idx_t;

  // Valid bits are kept apart, so the record needs no reset.
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;           // VA[47:12] of the access that walked
    lcr_level_e        level;         // LEVEL_4K, LEVEL_2M or LEVEL_1G
    logic              piece;         // 1 GiB piece of an Sv48 512 GiB leaf
    logic [ASID_W-1:0] asid;
    logic              global_page;
    logic [PPN_W-1:0]  ppn;           // superpage low bits are zero
    logic              user;
    logic              read_ok;       // R and A
    logic              exec_read_ok;  // (R or X) and A
    logic              write_ok;      // W, D and A
    logic              page_fault;    // failed walk, removed on first hit
    logic              access_fault;  // failed walk, removed on first hit
  } entry_t;

  // ENTRIES
  logic        [DTLB_ENTRIES-1:0]                   valid_q;
  logic        [DTLB_ENTRIES-1:0]                   valid_d;
  entry_t      [DTLB_ENTRIES-1:0]                   entries_q;
  logic        [DTLB_ENTRIES-1:0]                   fault_entry;
  logic        [DTLB_ENTRIES-1:0]                   consume;
  entry_idx_t                                       rotate_q;
  entry_idx_t                                       rotate_d;

  // CSR DECODE
  lcr_priv_e                                        priv;
  logic                                             translate;
  logic                                             sv48;
  logic                                             user_mode;
  logic                                             unused_pmp;

  // LOOKUP
  logic        [   TLB_PORTS-1:0][DTLB_ENTRIES-1:0] port_hits;
  logic        [   TLB_PORTS-1:0]                   need_walk;
  logic        [   TLB_PORTS-1:0][       VPN_W-1:0] port_vpn;
  walk_id_t    [   TLB_PORTS-1:0]                   walk_id;
  logic        [   TLB_PORTS-1:0]                   walk_retry;
  logic        [   TLB_PORTS-1:0]                   walk_full;

  // FILL
  logic                                             fill_valid;
  logic        [       VPN_W-1:0]                   fill_vpn;
  logic        [      ASID_W-1:0]                   fill_asid;
  logic                                             fill_sv48;
  xword_t                                           fill_pte;
  lcr_level_e                                       fill_level;
  logic                                             fill_page_fault;
  logic                                             fill_access_fault;
  logic        [       PPN_W-1:0]                   leaf_ppn;
  logic                                             leaf_misaligned;
  logic                                             leaf_bad;
  logic                                             new_access_fault;
  logic                                             new_page_fault;
  entry_t                                           new_entry;
  logic        [DTLB_ENTRIES-1:0]                   overlap;
  logic                                             any_free;
  logic                                             any_fault;
  entry_idx_t                                       first_free;
  entry_idx_t                                       first_fault;
  entry_idx_t                                       victim;

  // SFENCE
  logic                                             sfence_pending_q;
  lcr_sfence_t                                      sfence_q;
  logic                                             sfence_done_q;
  logic                                             sfence_now;
  logic        [DTLB_ENTRIES-1:0]                   sfence_match;

  // CSR DECODE
  assign priv = data_priv(csr_i);
  assign translate = csr_i.satp_mode != SATP_BARE && priv != PRIV_M;
  assign sv48 = csr_i.satp_mode == SATP_SV48;
  assign user_mode = priv == PRIV_U;
  assign unused_pmp = ^{csr_i.pmpcfg, csr_i.pmpaddr};

  // LOOKUP PORTS
  // Permission is worked out per entry beside the tag compare and folded into the one-hot
  // select, which keeps the check off the end of the CAM path.
  for (genvar port = 0; port < TLB_PORTS; port++) begin : g_port
    va_t                     va;
    logic                    canonical;
    logic                    lookup;
    logic [DTLB_ENTRIES-1:0] hit;
    logic [DTLB_ENTRIES-1:0] allow;
    logic [DTLB_ENTRIES-1:0] span_1g;
    logic [DTLB_ENTRIES-1:0] span_2m;
    logic [DTLB_ENTRIES-1:0] access_fault;
    logic                    tlb_hit;
    logic                    allowed;
    logic                    access_fault_hit;
    logic                    hit_1g;
    logic                    hit_2m;
    logic [       PPN_W-1:0] hit_ppn;
    logic [       PPN_W-1:0] va_ppn;
    logic [       PPN_W-1:0] page;

    assign va = req_i[port].vaddr;
    assign port_vpn[port] = va[PAGE_OFFSET_W+:VPN_W];
    assign canonical = sv48 ? (&va[VA_W-1:SV48_VA_MSB] || !(|va[VA_W-1:SV48_VA_MSB])) :
        (&va[VA_W-1:SV39_VA_MSB] || !(|va[VA_W-1:SV39_VA_MSB]));
    assign lookup = req_i[port].valid && translate && canonical;

    // Compare and check
    for (genvar entry = 0; entry < DTLB_ENTRIES; entry++) begin : g_entry
      logic tag_match;
      logic context_match;
      logic user_ok;
      logic kind_ok;
      assign tag_match = entries_q[entry].vpn[VPN_W-1:VPN_1G_LO] == port_vpn[port][VPN_W-1:VPN_1G_LO] &&
          (entries_q[entry].level == LEVEL_1G ||
           entries_q[entry].vpn[VPN_1G_LO-1:VPN_2M_LO] == port_vpn[port][VPN_1G_LO-1:VPN_2M_LO]) &&
          (entries_q[entry].level != LEVEL_4K ||
           entries_q[entry].vpn[VPN_2M_LO-1:0] == port_vpn[port][VPN_2M_LO-1:0]);
      assign context_match = entries_q[entry].global_page || entries_q[entry].asid == csr_i.asid;
      assign hit[entry] = valid_q[entry] && tag_match && context_match;

      assign user_ok = user_mode ? entries_q[entry].user : (!entries_q[entry].user || csr_i.sum);
      assign kind_ok = (req_i[port].acc == ACC_LOAD) ?
          (csr_i.mxr ? entries_q[entry].exec_read_ok : entries_q[entry].read_ok) : entries_q[entry].write_ok;
      assign allow[entry] = user_ok && kind_ok;

      assign span_1g[entry] = entries_q[entry].level == LEVEL_1G;
      assign span_2m[entry] = entries_q[entry].level == LEVEL_2M;
      assign access_fault[entry] = entries_q[entry].access_fault;
    end

    // Select
    assign tlb_hit = |hit;
    assign allowed = |(hit & allow);
    assign access_fault_hit = |(hit & access_fault);
    assign hit_1g = |(hit & span_1g);
    assign hit_2m = |(hit & span_2m);

    always_comb begin
      hit_ppn = '0;
      for (int entry = 0; entry < DTLB_ENTRIES; entry++) begin
        hit_ppn |= entries_q[entry].ppn & {PPN_W{hit[entry]}};
      end
    end

    // Physical address
    always_comb begin
      va_ppn = '0;
      if (hit_1g) begin
        va_ppn[VPN_1G_LO-1:0] = port_vpn[port][VPN_1G_LO-1:0];
      end else if (hit_2m) begin
        va_ppn[VPN_2M_LO-1:0] = port_vpn[port][VPN_2M_LO-1:0];
      end
    end

    assign page = hit_ppn | va_ppn;

    // Response
    always_comb begin
      rsp_o[port] = '0;
      if (req_i[port].valid) begin
        rsp_o[port].paddr = va[PA_W-1:0];
        if (!translate) begin
          rsp_o[port].hit = 1'b1;
          rsp_o[port].access_fault = |va[VA_W-1:PA_W];
        end else if (!canonical) begin
          rsp_o[port].hit = 1'b1;
          rsp_o[port].page_fault = 1'b1;
        end else if (tlb_hit) begin
          rsp_o[port].hit = 1'b1;
          rsp_o[port].paddr = {page, va[PAGE_OFFSET_W-1:0]};
          rsp_o[port].access_fault = access_fault_hit;
          rsp_o[port].page_fault = !allowed && !access_fault_hit;
        end else begin
          rsp_o[port].miss = 1'b1;
          rsp_o[port].retry = walk_retry[port];
          rsp_o[port].walk_full = walk_full[port];
          rsp_o[port].walk_id = walk_id[port];
        end
      end
    end

    assign port_hits[port] = hit & {DTLB_ENTRIES{lookup}};
    assign need_walk[port] = lookup && !tlb_hit;
  end

  // WALKS
  lcr_dtlb_walk u_walk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .need_i             (need_walk),
      .vpn_i              (port_vpn),
      .asid_i             (csr_i.asid),
      .sv48_i             (sv48),
      .walk_id_o          (walk_id),
      .retry_o            (walk_retry),
      .full_o             (walk_full),
      .stale_all_i        (sfence_now),
      .walk_req_valid_o   (walk_req_valid_o),
      .walk_req_ready_i   (walk_req_ready_i),
      .walk_req_o         (walk_req_o),
      .walk_rsp_valid_i   (walk_rsp_valid_i),
      .walk_rsp_i         (walk_rsp_i),
      .fill_valid_o       (fill_valid),
      .fill_vpn_o         (fill_vpn),
      .fill_asid_o        (fill_asid),
      .fill_sv48_o        (fill_sv48),
      .fill_pte_o         (fill_pte),
      .fill_level_o       (fill_level),
      .fill_page_fault_o  (fill_page_fault),
      .fill_access_fault_o(fill_access_fault),
      .walk_done_o        (walk_done_o)
  );

  // LEAF CHECKS
  assign leaf_ppn = fill_pte[PTE_PPN_HI:PTE_PPN_LO];

  always_comb begin
    case (fill_level)
      LEVEL_2M:   leaf_misaligned = |leaf_ppn[VPN_2M_LO-1:0];
      LEVEL_1G:   leaf_misaligned = |leaf_ppn[VPN_1G_LO-1:0];
      LEVEL_512G: leaf_misaligned = |leaf_ppn[VPN_512G_LO-1:0];
      default:    leaf_misaligned = 1'b0;
    endcase
  end

  assign leaf_bad = !fill_pte[PTE_V] || !(fill_pte[PTE_R] || fill_pte[PTE_X]) ||
      (fill_pte[PTE_W] && !fill_pte[PTE_R]) || |fill_pte[XLEN-1:PTE_RSVD_LO] ||
      (fill_level == LEVEL_512G && !fill_sv48) || leaf_misaligned;
  assign new_access_fault = fill_access_fault;
  assign new_page_fault = !fill_access_fault && (fill_page_fault || leaf_bad);

  // NEW ENTRY
  // A failed walk is kept as a non-global 4 KiB entry that only carries the fault.
  always_comb begin
    new_entry              = '0;
    new_entry.vpn          = fill_vpn;
    new_entry.level        = LEVEL_4K;
    new_entry.asid         = fill_asid;
    new_entry.page_fault   = new_page_fault;
    new_entry.access_fault = new_access_fault;
    if (!new_page_fault && !new_access_fault) begin
      new_entry.level        = (fill_level == LEVEL_512G) ? LEVEL_1G : fill_level;
      new_entry.piece        = fill_level == LEVEL_512G;
      new_entry.global_page  = fill_pte[PTE_G];
      new_entry.ppn          = leaf_ppn;
      new_entry.user         = fill_pte[PTE_U];
      new_entry.read_ok      = fill_pte[PTE_R] && fill_pte[PTE_A];
      new_entry.exec_read_ok = (fill_pte[PTE_R] || fill_pte[PTE_X]) && fill_pte[PTE_A];
      new_entry.write_ok     = fill_pte[PTE_W] && fill_pte[PTE_D] && fill_pte[PTE_A];
      if (fill_level == LEVEL_512G) begin
        new_entry.ppn[VPN_512G_LO-1:VPN_1G_LO] = fill_vpn[VPN_512G_LO-1:VPN_1G_LO];
      end
    end
  end

  // OVERLAP
  // Entries that a new page covers, or that cover it, go when it is written, so that a lookup
  // never hits twice even after the page tables changed without a fence.
  for (genvar entry = 0; entry < DTLB_ENTRIES; entry++) begin : g_overlap
    logic either_1g;
    logic either_large;
    assign either_1g = entries_q[entry].level == LEVEL_1G || new_entry.level == LEVEL_1G;
    assign either_large = entries_q[entry].level != LEVEL_4K || new_entry.level != LEVEL_4K;
    assign overlap[entry] = valid_q[entry] &&
        entries_q[entry].vpn[VPN_W-1:VPN_1G_LO] == new_entry.vpn[VPN_W-1:VPN_1G_LO] &&
        (either_1g || entries_q[entry].vpn[VPN_1G_LO-1:VPN_2M_LO] == new_entry.vpn[VPN_1G_LO-1:VPN_2M_LO]) &&
        (either_large || entries_q[entry].vpn[VPN_2M_LO-1:0] == new_entry.vpn[VPN_2M_LO-1:0]) &&
        (entries_q[entry].global_page || new_entry.global_page || entries_q[entry].asid == new_entry.asid);
  end

  // VICTIM
  for (genvar entry = 0; entry < DTLB_ENTRIES; entry++) begin : g_fault_entry
    assign fault_entry[entry] = entries_q[entry].page_fault || entries_q[entry].access_fault;
  end

  // A failed-walk entry is replaced before any translation, because it only waits for one lookup
  // and would otherwise push translations out of a full TLB.
  always_comb begin
    first_free  = '0;
    first_fault = '0;
    for (int entry = DTLB_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        first_free = entry_idx_t'(entry);
      end
      if (valid_q[entry] && fault_entry[entry]) begin
        first_fault = entry_idx_t'(entry);
      end
    end
  end

  assign any_free  = !(&valid_q);
  assign any_fault = |(valid_q & fault_entry);
  assign victim    = any_free ? first_free : (any_fault ? first_fault : rotate_q);

  always_comb begin
    rotate_d = rotate_q;
    if (fill_valid && !any_free && !any_fault) begin
      rotate_d = (int'(rotate_q) == DTLB_ENTRIES - 1) ? '0 : rotate_q + entry_idx_t'(1);
    end
  end

  // SFENCE.VMA
  // Invalidation waits for older stores to drain. Walks started before that may have read old
  // PTEs, so every walk in flight then is marked stale.
  assign sfence_now = sfence_pending_q && stores_drained_i;

  for (genvar entry = 0; entry < DTLB_ENTRIES; entry++) begin : g_sfence
    logic [VPN_W-1:0] fence_vpn;
    logic             address_match;
    logic             asid_match;
    assign fence_vpn = sfence_q.vaddr[PAGE_OFFSET_W+:VPN_W];
    assign address_match = entries_q[entry].vpn[VPN_W-1:VPN_512G_LO] == fence_vpn[VPN_W-1:VPN_512G_LO] &&
        (entries_q[entry].piece ||
         (entries_q[entry].vpn[VPN_512G_LO-1:VPN_1G_LO] == fence_vpn[VPN_512G_LO-1:VPN_1G_LO] &&
          (entries_q[entry].level == LEVEL_1G ||
           (entries_q[entry].vpn[VPN_1G_LO-1:VPN_2M_LO] == fence_vpn[VPN_1G_LO-1:VPN_2M_LO] &&
            (entries_q[entry].level == LEVEL_2M ||
             entries_q[entry].vpn[VPN_2M_LO-1:0] == fence_vpn[VPN_2M_LO-1:0])))));
    assign asid_match = !entries_q[entry].global_page && entries_q[entry].asid == sfence_q.asid;
    assign sfence_match[entry] = (sfence_q.rs1_zero || address_match) &&
        (sfence_q.rs2_zero || asid_match);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_pending_q <= 1'b0;
      sfence_done_q    <= 1'b0;
    end else begin
      sfence_done_q <= sfence_now;
      if (sfence_valid_i) begin
        sfence_pending_q <= 1'b1;
      end else if (sfence_now) begin
        sfence_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sfence_valid_i) begin
      sfence_q <= sfence_i;
    end
  end

  assign sfence_done_o = sfence_done_q;

  // ENTRY UPDATE
  // A failed-walk entry is dropped once any port has hit it, so a later access walks again.
  always_comb begin
    consume = '0;
    for (int port = 0; port < TLB_PORTS; port++) begin
      consume |= port_hits[port] & fault_entry;
    end
  end

  always_comb begin
    valid_d = valid_q & ~consume;
    if (sfence_now) begin
      valid_d &= ~sfence_match;
    end
    if (fill_valid) begin
      valid_d &= ~overlap;
      valid_d[victim] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      rotate_q <= '0;
    end else begin
      valid_q  <= valid_d;
      rotate_q <= rotate_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid) begin
      entries_q[victim] <= new_entry;
    end
  end

  // ASSERTIONS
  for (genvar port = 0; port < TLB_PORTS; port++) begin : g_checks
    `LCR_ASSERT_ONEHOT0(a_one_hit, port_hits[port])
    `LCR_ASSERT(a_hit_or_miss, req_i[port].valid |-> rsp_o[port].hit != rsp_o[port].miss)
    `LCR_ASSERT(a_idle_quiet, !req_i[port].valid |-> rsp_o[port] == '0)
    `LCR_ASSERT(a_one_fault, !(rsp_o[port].page_fault && rsp_o[port].access_fault))
    `LCR_ASSERT_KNOWN(a_rsp_known, !req_i[port].valid || !$isunknown(rsp_o[port]))

    `LCR_COVER(c_hit_2m, |(port_hits[port] & g_port[port].span_2m))
    `LCR_COVER(c_hit_1g, |(port_hits[port] & g_port[port].span_1g))
    `LCR_COVER(c_permission_fault, rsp_o[port].hit && rsp_o[port].page_fault && |port_hits[port])
  end

  `LCR_ASSERT(a_one_fence, sfence_valid_i |-> !sfence_pending_q)
  `LCR_ASSERT(a_fence_after_drain, sfence_done_o |-> $past(stores_drained_i))
  `LCR_ASSERT(a_no_fill_on_fence, !(fill_valid && sfence_now))
  `LCR_ASSERT_KNOWN(a_sfence_done_known, sfence_done_o)
  `LCR_ASSERT_KNOWN(a_valid_known, valid_q)
  `LCR_ASSERT_KNOWN(a_fill_known, !fill_valid || !$isunknown(new_entry))

  `LCR_COVER(c_fault_entry_used, |consume)
  `LCR_COVER(c_fill_overlap, fill_valid && |overlap)
  `LCR_COVER(c_fill_piece, fill_valid && new_entry.piece)
  `LCR_COVER(c_fill_misaligned, fill_valid && leaf_misaligned && !fill_page_fault)
  `LCR_COVER(c_fill_over_fault, fill_valid && !any_free && any_fault)
  `LCR_COVER(c_fill_rotate, fill_valid && !any_free && !any_fault)
  `LCR_COVER(c_fence_all, sfence_now && sfence_q.rs1_zero && sfence_q.rs2_zero)
  `LCR_COVER(c_fence_asid, sfence_now && sfence_q.rs1_zero && !sfence_q.rs2_zero)
  `LCR_COVER(c_fence_address, sfence_now && !sfence_q.rs1_zero && sfence_q.rs2_zero)
  `LCR_COVER(c_fence_both, sfence_now && !sfence_q.rs1_zero && !sfence_q.rs2_zero)
  `LCR_COVER(c_fence_waits, sfence_pending_q && !stores_drained_i)

`ifndef LCR_SYNTHESIS
  logic [DTLB_ENTRIES-1:0] piece;

  for (genvar entry = 0; entry < DTLB_ENTRIES; entry++) begin : g_piece
    assign piece[entry] = entries_q[entry].piece;
  end

  `LCR_COVER(c_fence_piece, sfence_now && !sfence_q.rs1_zero && |(sfence_match & valid_q & piece))
`endif

endmodule
