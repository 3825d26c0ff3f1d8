// One vector access lane beside a load pipe, from V0 to its outcome in V3.
module lcr_vseq_lane
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // ACCESS, V0
    input logic      in_valid_i,
    input lcr_vacc_t in_i,
    input epoch_t    epoch_i,     // current epoch, older accesses have no side effects
    input epoch_t    grp_epoch_i, // the same for window halves

    // CACHE AND TRANSLATION
    output lcr_dc_tag_req_t  dc_tag_req_o,    // V0
    output lcr_tlb_req_t     tlb_req_o,       // V1
    input  lcr_tlb_rsp_t     tlb_rsp_i,
    input  lcr_pmp_cfg_t     pmp_cfg_i,       // V2
    output lcr_dc_ld_req_t   dc_ld_req_o,     // V2
    output logic             dc_deny_o,       // V3, the cache request of V2 must not allocate
    /* verilator lint_off UNUSEDSIGNAL */
    // The miss outcome fields are taken in V3 from their own ports.
    input  lcr_dc_ld_rsp_t   dc_ld_rsp_i,     // V2
    /* verilator lint_on UNUSEDSIGNAL */
    input  lcr_dc_ld_data_t  dc_ld_data_i,    // V3
    output lcr_dc_grp_req_t  dc_grp_req_o,    // V2, window half
    input  lcr_dc_grp_data_t dc_grp_data_i,   // V3
    input  logic             dc_mshr_wait_i,
    input  logic             dc_mshr_busy_i,

    // STORE SEARCH, V2
    output lcr_fwd_req_t                  fwd_req_o,
    output pa_t                           csb_fwd_paddr_o,   // own copy of the address for the CSB
    /* verilator lint_off UNUSEDSIGNAL */
    // Any overlap makes the access wait, so the forwarded bytes are not read.
    input  lcr_fwd_rsp_t                  sq_fwd_rsp_i,
    input  lcr_fwd_rsp_t                  csb_fwd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [LINE_BYTES-1:0] fwd_grp_mask_o,
    input  logic                          sq_grp_overlap_i,
    input  logic                          csb_grp_overlap_i,

    // OUTCOME, V3
    output logic v1_busy_o,  // the V1 request carries this lane's payload
    output logic v2_busy_o,  // the V2 requests carry this lane's payload
    output logic out_valid_o,
    output logic out_read_o,  // a live load access read the cache, before its error check
    output lcr_vacc_t out_acc_o,
    output lcr_vres_t out_res_o,
    output logic [3:0][XLEN-1:0] out_grp_data_o,  // window half at its window words
    output lcr_err_event_t err_event_o
);

  `include "lcr_assert.svh"

  typedef struct packed {
    logic       decided;
    lcr_vout_e  outcome;
    lcr_vwake_e wake;
    lcr_cause_e cause;
  } verdict_t;

  function automatic verdict_t verdict(lcr_vout_e outcome, lcr_vwake_e wake, lcr_cause_e cause);
    verdict_t result;
    result.decided = 1'b1;
    result.outcome = outcome;
    result.wake    = wake;
    result.cause   = cause;
    return result;
  endfunction

  // V0
  logic v0_misaligned;

  always_comb begin
    case (in_i.size)
      SIZE_B: v0_misaligned = 1'b0;
      SIZE_H: v0_misaligned = in_i.va[0];
      SIZE_W: v0_misaligned = |in_i.va[1:0];
      SIZE_D: v0_misaligned = |in_i.va[2:0];
    endcase
  end

  assign dc_tag_req_o.valid = in_valid_i && !in_i.is_store && !v0_misaligned;
  assign dc_tag_req_o.set   = in_i.va[LINE_OFF_W+:SET_W];
  assign dc_tag_req_o.banks = '1;  // a lane may read a window over every bank of its sub-bank

  // V0/V1 REGISTER
  logic      v1_valid_q;
  lcr_vacc_t v1_q;
  logic      v1_misaligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      v1_q            <= in_i;
      v1_misaligned_q <= v0_misaligned;
    end
  end

  // V1 TRANSLATION
  logic v1_live;

  assign v1_live = v1_valid_q && v1_q.epoch == (v1_q.grp.valid ? grp_epoch_i : epoch_i);

  assign tlb_req_o.valid = v1_live && !v1_misaligned_q;
  assign tlb_req_o.vaddr = v1_q.va;
  assign tlb_req_o.acc = v1_q.is_store ? ACC_STORE : ACC_LOAD;

  // Window half as banks, line halves and line bytes. The page offset is not translated.
  logic [3:0] v1_grp_banks;
  logic [3:0] v1_grp_half;
  logic [LINE_BYTES-1:0] v1_grp_bytes;

  always_comb begin
    v1_grp_banks = '0;
    v1_grp_half  = '0;
    v1_grp_bytes = '0;
    for (int k = 0; k < 4; k++) begin
      logic [2:0] word;
      logic [1:0] window_word;
      word = v1_q.va[5:3] + 3'(k);
      window_word = v1_q.grp.pos + 2'(k);
      if (v1_q.grp.words[k]) begin
        v1_grp_banks[word[1:0]] = 1'b1;
        v1_grp_half[word[1:0]] = word[2];
        v1_grp_bytes = v1_grp_bytes |
            (LINE_BYTES'(v1_q.grp.act[8*window_word+:8]) << (8 * 32'(word)));
      end
    end
  end

  logic         [3:0] v2_grp_banks_q;
  logic         [3:0] v2_grp_half_q;

  // V1/V2 REGISTER
  logic               v2_valid_q;
  lcr_vacc_t          v2_q;
  logic               v2_misaligned_q;
  lcr_tlb_rsp_t       v2_tlb_q;
  logic               v2_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_valid_q <= 1'b0;
    end else begin
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_valid_q) begin
      v2_q            <= v1_q;
      v2_misaligned_q <= v1_misaligned_q;
      v2_grp_banks_q  <= v1_grp_banks;
      v2_grp_half_q   <= v1_grp_half;
      v2_tlb_q        <= tlb_req_o.valid ? tlb_rsp_i : '0;
    end
  end

  // REQUEST COPIES
  // The cache request, the SQ search and the CSB search each take the translated address from a copy of
  // their own, because every address bit fans out to some hundred compares. The copies and the request
  // fields load every cycle and are zero while V2 is empty, so the top merges them with the load pipe's
  // requests by an OR and no stage valid selects them.
  (* keep *)pa_t                        v2_dc_paddr_q;
  (* keep *)pa_t                        v2_fwd_paddr_q;
  (* keep *)pa_t                        v2_csb_paddr_q;

  lcr_size_e                  v2_req_size_q;
  sq_idx_t                    v2_req_sq_tail_q;
  logic      [LINE_BYTES-1:0] v2_req_line_mask_q;
  logic                       v2_grp_valid_q;
  logic      [LINE_BYTES-1:0] v2_fwd_grp_mask_q;

  always_ff @(posedge clk_i) begin
    v2_dc_paddr_q <= v1_valid_q ? tlb_rsp_i.paddr : '0;
    v2_fwd_paddr_q <= v1_valid_q ? tlb_rsp_i.paddr : '0;
    v2_csb_paddr_q <= v1_valid_q ? tlb_rsp_i.paddr : '0;
    v2_req_size_q <= v1_valid_q ? v1_q.size : SIZE_B;
    v2_req_sq_tail_q <= v1_valid_q ? v1_q.sq_tail : '0;
    v2_req_line_mask_q <= v1_valid_q ? access_line_mask(
        tlb_rsp_i.paddr[LINE_OFF_W-1:0], v1_q.size
    ) : '0;
    v2_fwd_grp_mask_q <= v1_valid_q && v1_q.grp.valid && !v1_q.is_store ? v1_grp_bytes : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_grp_valid_q <= 1'b0;
    end else begin
      v2_grp_valid_q <= v1_valid_q && v1_q.grp.valid && !v1_q.is_store;
    end
  end

  // Cache request of V2, decided here so that the cache's RAM arbitration starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_req_q <= 1'b0;
    end else begin
      v2_req_q <= tlb_req_o.valid && !v1_q.is_store && tlb_rsp_i.hit && !tlb_rsp_i.page_fault &&
          !tlb_rsp_i.access_fault;
    end
  end

  // V2 CHECKS
  logic          v2_live;
  logic          pmp_fault;
  lcr_pma_attr_t pma_attr;
  logic          pma_denied;
  verdict_t      v2_early;
  lcr_cause_e    page_cause;
  lcr_cause_e    access_cause;
  lcr_cause_e    misaligned_cause;

  assign v2_live = v2_valid_q && v2_q.epoch == (v2_q.grp.valid ? grp_epoch_i : epoch_i);

  lcr_pmp u_pmp (
      .paddr_i(v2_tlb_q.paddr),
      .size_i (v2_q.size),
      .acc_i  (v2_q.is_store ? ACC_STORE : ACC_LOAD),
      .cfg_i  (pmp_cfg_i),
      .fault_o(pmp_fault)
  );

  lcr_pma #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr_i(v2_tlb_q.paddr),
      .attr_o (pma_attr)
  );

  // Later words of a window half or a store window, each checked on its own
  logic [3:1] word_pmp_fault;
  logic [3:1] word_pma_denied;

  for (genvar k = 1; k < 4; k++) begin : g_word_check
    pa_t word_pa;
    lcr_pma_attr_t word_attr;

    assign word_pa = {
      v2_tlb_q.paddr[PA_W-1:LINE_OFF_W], v2_tlb_q.paddr[LINE_OFF_W-1:3] + 3'(k), 3'b000
    };

    lcr_pmp u_word_pmp (
        .paddr_i(word_pa),
        .size_i (SIZE_D),
        .acc_i  (v2_q.is_store ? ACC_STORE : ACC_LOAD),
        .cfg_i  (pmp_cfg_i),
        .fault_o(word_pmp_fault[k])
    );

    lcr_pma #(
        .PMA_REGIONS(PMA_REGIONS)
    ) u_word_pma (
        .paddr_i(word_pa),
        .attr_o (word_attr)
    );

    assign word_pma_denied[k] = v2_q.grp.valid && v2_q.grp.words[k] &&
        (!word_attr.hit || word_attr.io || (v2_q.is_store ? !word_attr.writable : !word_attr.readable));
  end

  logic grp_denied;

  logic any_pmp_fault;

  assign any_pmp_fault = pmp_fault || (v2_q.grp.valid && |(word_pmp_fault & v2_q.grp.words[3:1]));
  assign grp_denied = any_pmp_fault || |word_pma_denied;

  // Vector accesses to I/O regions are refused.
  assign pma_denied = !pma_attr.hit || pma_attr.io ||
      (v2_q.is_store ? !pma_attr.writable : !pma_attr.readable);

  assign page_cause = v2_q.is_store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
  assign access_cause = v2_q.is_store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
  assign misaligned_cause = v2_q.is_store ? CAUSE_ST_MISALIGNED : CAUSE_LD_MISALIGNED;

  always_comb begin
    v2_early = '0;
    if (v2_misaligned_q) begin
      v2_early = verdict(VOUT_FAULT, VWAKE_NOW, misaligned_cause);
    end else if (v2_tlb_q.retry) begin
      v2_early = verdict(VOUT_RETRY, VWAKE_NOW, CAUSE_NONE);
    end else if (v2_tlb_q.walk_full || v2_tlb_q.miss) begin
      v2_early = verdict(VOUT_RETRY, VWAKE_EVENT, CAUSE_NONE);
    end else if (v2_tlb_q.page_fault) begin
      v2_early = verdict(VOUT_FAULT, VWAKE_NOW, page_cause);
    end else if (v2_tlb_q.access_fault || pmp_fault || pma_denied || grp_denied) begin
      v2_early = verdict(VOUT_FAULT, VWAKE_NOW, access_cause);
    end else if (v2_q.is_store) begin
      v2_early = verdict(VOUT_DONE, VWAKE_NOW, CAUSE_NONE);
    end
  end

  // PMP, PMA and the epoch stay off the cache request to keep the RAM arbitration short. A request that
  // fails one of them reads the tags and data and is denied to the cache in V3, so it never allocates.
  assign dc_ld_req_o.valid = v2_req_q;
  assign dc_ld_req_o.paddr = v2_dc_paddr_q;
  assign dc_ld_req_o.size = v2_req_size_q;

  assign v1_busy_o = v1_valid_q;
  assign v2_busy_o = v2_valid_q;

  // The bank map comes from flops, and the request valid gates it.
  assign dc_grp_req_o.valid = v2_grp_valid_q;
  assign dc_grp_req_o.banks = v2_grp_banks_q;
  assign dc_grp_req_o.half = v2_grp_half_q;
  assign fwd_grp_mask_o = v2_fwd_grp_mask_q;

  // The search has no side effects, so it runs before the PMP and PMA verdict is known.
  assign fwd_req_o.valid = v2_live && !v2_q.is_store && !v2_misaligned_q && v2_tlb_q.hit;
  assign fwd_req_o.lq_idx = '0;
  assign fwd_req_o.paddr = v2_fwd_paddr_q;
  assign fwd_req_o.size = v2_req_size_q;
  assign fwd_req_o.sq_tail = v2_req_sq_tail_q;
  assign fwd_req_o.line_mask = v2_req_line_mask_q;
  assign csb_fwd_paddr_o = v2_csb_paddr_q;

  // V2/V3 REGISTER
  logic      dc_deny_q;
  logic      v3_valid_q;
  lcr_vacc_t v3_q;
  verdict_t  v3_early_q;
  pa_t       v3_pa_q;
  logic      v3_tag_busy_q;
  logic      v3_tag_error_q;
  logic      v3_hit_q;
  logic      v3_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_valid_q <= 1'b0;
      dc_deny_q  <= 1'b0;
    end else begin
      v3_valid_q <= v2_valid_q;
      dc_deny_q  <= dc_ld_req_o.valid && (!v2_live || grp_denied || pma_denied);
    end
  end

  // SEARCH ANSWERS
  // The answers are registered as they arrive and reduced in V3, because the search itself fills V2.
  logic       v3_sq_replay_q;
  logic [7:0] v3_sq_mask_q;
  logic [7:0] v3_csb_mask_q;
  logic       v3_sq_grp_q;
  logic       v3_csb_grp_q;
  logic       v3_overlap;

  always_ff @(posedge clk_i) begin
    v3_sq_replay_q <= sq_fwd_rsp_i.replay;
    v3_sq_mask_q   <= sq_fwd_rsp_i.mask;
    v3_csb_mask_q  <= csb_fwd_rsp_i.mask;
    v3_sq_grp_q    <= sq_grp_overlap_i;
    v3_csb_grp_q   <= csb_grp_overlap_i;
  end

  // A window half waits only on its active bytes, which its own mask covers, first word included.
  assign v3_overlap = v3_q.grp.valid ? v3_sq_grp_q || v3_csb_grp_q :
      v3_sq_replay_q || |v3_sq_mask_q || |v3_csb_mask_q;

  always_ff @(posedge clk_i) begin
    if (v2_valid_q) begin
      v3_q           <= v2_q;
      v3_early_q     <= v2_early;
      v3_pa_q        <= v2_tlb_q.paddr;
      v3_tag_busy_q  <= dc_ld_rsp_i.tag_busy;
      v3_tag_error_q <= dc_ld_rsp_i.tag_ce || dc_ld_rsp_i.tag_ue;
      v3_hit_q       <= dc_ld_rsp_i.hit;
      v3_granted_q   <= dc_ld_rsp_i.granted;
    end
  end

  // V3 OUTCOME
  // A tag error retries after the cache has repaired the row. A correctable word is used corrected,
  // because a retry would read a stuck bit again, and only an uncorrectable word faults.
  verdict_t v3_verdict;
  logic     v3_read;
  logic     v3_data_ue;

  always_comb begin
    v3_verdict = verdict(VOUT_DONE, VWAKE_NOW, CAUSE_NONE);
    if (v3_early_q.decided) begin
      v3_verdict = v3_early_q;
    end else if (v3_overlap) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_EVENT, CAUSE_NONE);
    end else if (v3_tag_busy_q) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_NOW, CAUSE_NONE);
    end else if (v3_tag_error_q) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_NOW, CAUSE_NONE);
    end else if (!v3_hit_q && dc_mshr_busy_i) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_NOW, CAUSE_NONE);
    end else if (!v3_hit_q) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_EVENT, CAUSE_NONE);
    end else if (!v3_granted_q) begin
      v3_verdict = verdict(VOUT_RETRY, VWAKE_NOW, CAUSE_NONE);
    end else if (v3_data_ue) begin
      v3_verdict = verdict(VOUT_FAULT, VWAKE_NOW, CAUSE_HW_ERROR);
    end
  end

  // Words of a window half that hold an active byte
  logic [3:0] v3_used;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic [1:0] window_word;
      window_word = v3_q.grp.pos + 2'(k);
      v3_used[k]  = v3_q.grp.words[k] && |v3_q.grp.act[8*window_word+:8];
    end
  end

  assign v3_data_ue = v3_q.grp.valid ? |(dc_grp_data_i.ue & v3_used) : dc_ld_data_i.ue;

  assign v3_read = v3_valid_q && v3_q.epoch == (v3_q.grp.valid ? grp_epoch_i : epoch_i) &&
      !v3_early_q.decided && !v3_overlap &&
      !v3_tag_busy_q && !v3_tag_error_q && v3_hit_q && v3_granted_q;

  // Element correction
  // An element lies in one aligned word, so the syndrome is that word's and its flipped bit is moved
  // down with the element's bytes.
  logic [XLEN-1:0] element_flip;

  for (genvar bit_index = 0; bit_index < XLEN; bit_index++) begin : g_element_flip
    localparam lcr_ecc_pkg::ecc_column_t COLUMN = lcr_ecc_pkg::ECC72_COLUMN[bit_index];

    assign element_flip[bit_index] = dc_ld_data_i.ce && !dc_ld_data_i.error_word &&
        dc_ld_data_i.syndrome == COLUMN[WORD_ECC_W-1:0];
  end

  assign dc_deny_o = dc_deny_q;
  assign out_valid_o = v3_valid_q;
  assign out_read_o = v3_read;
  assign out_acc_o = v3_q;
  assign out_res_o.outcome = v3_verdict.outcome;
  assign out_res_o.wake = v3_verdict.wake;
  assign out_res_o.cause = v3_verdict.cause;
  assign out_res_o.pa = v3_pa_q;
  assign out_res_o.data = dc_ld_data_i.data ^ (element_flip >> {v3_pa_q[2:0], 3'b000});

  always_comb begin
    out_grp_data_o = '0;
    for (int k = 0; k < 4; k++) begin
      if (v3_q.grp.words[k]) begin
        out_grp_data_o[2'(k)+v3_q.grp.pos] = dc_grp_data_i.data[k];
      end
    end
  end

  // ERROR EVENT
  // A window half logs its lowest used word in error, uncorrected when a used word is uncorrectable.
  logic       grp_ce_valid;
  logic [1:0] grp_ce_word;

  always_comb begin
    grp_ce_valid = 1'b0;
    grp_ce_word  = '0;
    for (int k = 3; k >= 0; k--) begin
      if (v3_used[k] && (dc_grp_data_i.ce[k] || dc_grp_data_i.ue[k])) begin
        grp_ce_valid = 1'b1;
        grp_ce_word  = 2'(k);
      end
    end
  end

  always_comb begin
    err_event_o        = '0;
    err_event_o.source = ERR_SRC_LOAD;
    if (v3_q.grp.valid) begin
      err_event_o.valid = v3_read && grp_ce_valid;
      err_event_o.uncorrectable = v3_data_ue;
      err_event_o.syndrome = dc_grp_data_i.syndrome[grp_ce_word];
      err_event_o.paddr = {
        v3_pa_q[PA_W-1:LINE_OFF_W], v3_pa_q[LINE_OFF_W-1:3] + 3'(grp_ce_word), 3'b000
      };
    end else begin
      err_event_o.valid         = v3_read && (dc_ld_data_i.ce || dc_ld_data_i.ue);
      err_event_o.uncorrectable = dc_ld_data_i.ue;
      err_event_o.syndrome      = dc_ld_data_i.syndrome;
      err_event_o.paddr         = {v3_pa_q[PA_W-1:3], 3'b000};
    end
  end

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{dc_mshr_wait_i, pma_attr.atomic, v2_tlb_q.hit,
                         v2_tlb_q.walk_id, v3_verdict.decided, g_word_check[1].word_attr,
                         g_word_check[2].word_attr, g_word_check[3].word_attr};
`endif

  `LCR_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `LCR_ASSERT_KNOWN(a_in_known, in_valid_i ? in_i : '0)
  `LCR_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `LCR_ASSERT(a_three_stages, out_valid_o |-> $past(in_valid_i, 3))
  `LCR_ASSERT(a_store_no_cache, dc_ld_req_o.valid |-> !v2_q.is_store)
  `LCR_ASSERT(
      a_request_checked,
      dc_ld_req_o.valid |-> v2_valid_q && !v2_misaligned_q && v2_tlb_q.hit && !v2_tlb_q.page_fault && !v2_tlb_q.access_fault)
  `LCR_ASSERT(a_request_address, dc_ld_req_o.valid |-> v2_dc_paddr_q == v2_tlb_q.paddr)
  `LCR_ASSERT(a_search_address, fwd_req_o.valid |-> v2_fwd_paddr_q == v2_tlb_q.paddr)
  `LCR_ASSERT(a_search_fields,
              v2_valid_q |-> v2_req_size_q == v2_q.size && v2_req_sq_tail_q == v2_q.sq_tail)
  `LCR_ASSERT(
      a_idle_requests_zero,
      !v2_valid_q |-> v2_dc_paddr_q == '0 && v2_fwd_paddr_q == '0 && v2_csb_paddr_q == '0 && fwd_grp_mask_o == '0 && !dc_grp_req_o.valid)
  `LCR_ASSERT(
      a_unchecked_denied,
      dc_ld_req_o.valid && !(v2_live && !pma_denied && !grp_denied && !pmp_fault) |=> dc_deny_o)
  `LCR_ASSERT(
      a_group_words,
      in_valid_i && in_i.grp.valid |-> in_i.size == SIZE_D && in_i.va[2:0] == '0 && in_i.grp.words[0])
  `LCR_ASSERT(
      a_tlb_answer,
      tlb_req_o.valid |-> tlb_rsp_i.hit != (tlb_rsp_i.miss || tlb_rsp_i.retry || tlb_rsp_i.walk_full))
  `LCR_ASSERT(a_fault_has_cause,
              out_valid_o && out_res_o.outcome == VOUT_FAULT |-> out_res_o.cause != CAUSE_NONE)

  `LCR_COVER(c_load_done, v3_read && v3_verdict.outcome == VOUT_DONE)
  `LCR_COVER(c_overlap, v3_valid_q && !v3_early_q.decided && v3_overlap)
  `LCR_COVER(c_miss, v3_valid_q && !v3_early_q.decided && !v3_overlap && !v3_hit_q)
  `LCR_COVER(c_page_fault, v3_valid_q && v3_early_q.decided && v3_early_q.cause == CAUSE_LD_PAGE)
  `LCR_COVER(c_stale, v3_valid_q && !v3_q.grp.valid && v3_q.epoch != epoch_i)
  `LCR_COVER(c_group_done, v3_read && v3_q.grp.valid && v3_verdict.outcome == VOUT_DONE)
  `LCR_ASSERT(
      a_grp_event_outcome,
      err_event_o.valid && v3_q.grp.valid |-> v3_verdict.outcome == (err_event_o.uncorrectable ? VOUT_FAULT : VOUT_DONE))
  `LCR_COVER(c_tag_error_retry,
             v3_valid_q && !v3_early_q.decided && !v3_overlap && !v3_tag_busy_q && v3_tag_error_q)
  `LCR_COVER(c_element_corrected,
             v3_read && !v3_q.grp.valid && dc_ld_data_i.ce && v3_verdict.outcome == VOUT_DONE)
  `LCR_COVER(c_group_corrected,
             v3_read && v3_q.grp.valid && grp_ce_valid && v3_verdict.outcome == VOUT_DONE)
  `LCR_COVER(c_group_overlap, v3_valid_q && v3_q.grp.valid && !v3_early_q.decided && v3_overlap)

endmodule
