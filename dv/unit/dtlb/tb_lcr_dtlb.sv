// Unit testbench of the data TLB with a walker model.
module tb_lcr_dtlb;
  import lcr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300_000;
  localparam int unsigned PAGES = 72;  // more than the 48 entries

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lcr_csr_t                       csr;
  lcr_tlb_req_t   [TLB_PORTS-1:0] req;
  lcr_tlb_rsp_t   [TLB_PORTS-1:0] rsp;
  logic                           walk_req_valid;
  logic                           walk_req_ready;
  lcr_walk_req_t                  walk_req;
  logic                           walk_rsp_valid;
  lcr_walk_rsp_t                  walk_rsp;
  lcr_walk_done_t                 walk_done;
  logic                           sfence_valid;
  lcr_sfence_t                    sfence;
  logic                           stores_drained;
  logic                           sfence_done;

  lcr_dtlb u_dtlb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .csr_i           (csr),
      .req_i           (req),
      .rsp_o           (rsp),
      .walk_req_valid_o(walk_req_valid),
      .walk_req_ready_i(walk_req_ready),
      .walk_req_o      (walk_req),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_i      (walk_rsp),
      .walk_done_o     (walk_done),
      .sfence_valid_i  (sfence_valid),
      .sfence_i        (sfence),
      .stores_drained_i(stores_drained),
      .sfence_done_o   (sfence_done)
  );

  // PAGE TABLES
  typedef struct {
    lcr_level_e level;
    xword_t     pte;
    logic       page_fault;
    logic       access_fault;
  } leaf_t;

  int unsigned table_salt;
  logic [8:0] huge_region;  // VA[47:39] of the Sv48 512 GiB leaf

  // Region rewritten over the hashed tables, mapped linearly by leaves of leaf.level
  typedef struct {
    logic [VPN_W-1:0] vpn;
    lcr_level_e       span;
    leaf_t            leaf;
  } remap_t;
  remap_t remaps[$];

  function automatic int unsigned mix(int unsigned a, int unsigned b);
    int unsigned h = a * 32'h9E3779B1 ^ (b + 32'h7F4A7C15 + (a << 6) + (a >> 2));
    h ^= h >> 15;
    h *= 32'h85EBCA6B;
    h ^= h >> 13;
    return h;
  endfunction

  // Leaf seen by a walk of vpn in the current address space
  function automatic leaf_t leaf_of(logic [VPN_W-1:0] vpn, lcr_csr_t c);
    leaf_t leaf;
    int unsigned h1 = mix(int'(vpn[35:18]), table_salt + int'(c.asid));
    int unsigned h;
    logic [PPN_W-1:0] ppn;
    logic global_page;
    leaf.page_fault   = 1'b0;
    leaf.access_fault = 1'b0;

    // Latest remap wins
    for (int i = remaps.size() - 1; i >= 0; i--)
    if ((vpn & level_mask(remaps[i].span)) == remaps[i].vpn) begin
      leaf = remaps[i].leaf;
      leaf.pte[53:10] = leaf.pte[53:10] |
          PPN_W'(offset_in(vpn, remaps[i].span) & level_mask(leaf.level));
      return leaf;
    end

    if (c.satp_mode == SATP_SV48 && vpn[35:27] == huge_region) begin
      leaf.level = LEVEL_512G;
      h = h1;
    end else if (h1 % 4 == 0) begin
      leaf.level = LEVEL_1G;
      h = h1;
    end else if (h1 % 4 == 1) begin
      leaf.level = LEVEL_2M;
      h = mix(int'(vpn[35:9]), table_salt + int'(c.asid));
    end else begin
      leaf.level = LEVEL_4K;
      h = mix(int'(vpn), table_salt + int'(c.asid));
    end
    ppn = {12'h000, h[31:0]};
    case (leaf.level)
      LEVEL_2M: ppn[8:0] = h[24] ? 9'h0 : 9'h4;
      LEVEL_1G: ppn[17:0] = h[24] ? 18'h0 : 18'h200;
      LEVEL_512G: ppn[26:0] = '0;
      default: ;
    endcase
    if (h[20:16] == 0) ppn[17:0] = h[24] ? ppn[17:0] : 18'h1;  // misaligned superpage now and then
    global_page = h[23:21] == 0;
    leaf.pte = '0;
    leaf.pte[PTE_V] = h[7:0] != 0;
    leaf.pte[PTE_R] = h[9:8] != 0;
    leaf.pte[PTE_W] = h[10];
    leaf.pte[PTE_X] = h[11];
    leaf.pte[PTE_U] = h[12];
    leaf.pte[PTE_G] = global_page;
    leaf.pte[PTE_A] = h[15:13] != 0;
    leaf.pte[PTE_D] = h[26:25] != 0;
    leaf.pte[53:10] = ppn;
    if (h[30:27] == 0) leaf.pte[60] = 1'b1;  // reserved bits set
    leaf.page_fault   = h[31:29] == 3'd5;
    leaf.access_fault = h[31:28] == 4'd9;
    return leaf;
  endfunction

  // Expected result of a lookup that hits
  function automatic lcr_tlb_rsp_t translate(va_t va, lcr_acc_e acc, lcr_csr_t c);
    lcr_tlb_rsp_t r = '0;
    leaf_t leaf;
    xword_t pte;
    logic [PPN_W-1:0] ppn;
    lcr_priv_e priv = data_priv(c);
    logic canonical;
    logic denied = 1'b0;
    r.hit = 1'b1;
    if (c.satp_mode == SATP_BARE || priv == PRIV_M) begin
      r.paddr = va[PA_W-1:0];
      r.access_fault = va[63:56] != 0;
      return r;
    end
    canonical = c.satp_mode == SATP_SV39 ? (&va[63:38] || ~|va[63:38]) : (&va[63:47] || ~|va[63:47]);
    if (!canonical) begin
      r.page_fault = 1'b1;
      return r;
    end
    leaf = leaf_of(va[47:12], c);
    pte  = leaf.pte;
    ppn  = pte[53:10];
    if (leaf.access_fault) begin
      r.access_fault = 1'b1;
      return r;
    end
    if (leaf.page_fault || !pte[PTE_V] || (!pte[PTE_R] && !pte[PTE_X]) || (pte[PTE_W] && !pte[PTE_R]) ||
        pte[63:54] != 0 || (leaf.level == LEVEL_512G && c.satp_mode == SATP_SV39) ||
        (leaf.level == LEVEL_2M && ppn[8:0] != 0) || (leaf.level == LEVEL_1G && ppn[17:0] != 0) ||
        (leaf.level == LEVEL_512G && ppn[26:0] != 0)) begin
      r.page_fault = 1'b1;
      return r;
    end
    if (priv == PRIV_U && !pte[PTE_U]) denied = 1'b1;
    if (priv == PRIV_S && pte[PTE_U] && !c.sum) denied = 1'b1;
    if (!pte[PTE_A]) denied = 1'b1;
    if (acc == ACC_LOAD && !(pte[PTE_R] || (c.mxr && pte[PTE_X]))) denied = 1'b1;
    if (acc != ACC_LOAD && !(pte[PTE_W] && pte[PTE_D])) denied = 1'b1;
    if (acc == ACC_AMO && !pte[PTE_R]) denied = 1'b1;
    if (denied) begin
      r.page_fault = 1'b1;
      return r;
    end
    case (leaf.level)
      LEVEL_4K: r.paddr = {ppn, va[11:0]};
      LEVEL_2M: r.paddr = {ppn[43:9], va[20:0]};
      LEVEL_1G: r.paddr = {ppn[43:18], va[29:0]};
      default:  r.paddr = {ppn[43:27], va[38:0]};
    endcase
    return r;
  endfunction

  // WALK TRACKING
  typedef struct {
    logic             busy;
    logic             requested;
    logic             stale;
    logic [VPN_W-1:0] vpn;
    int               alloc_cycle;
    int               rsp_cycle;    // -1 until the walker answers
    int               due;          // walker answer cycle
  } walk_t;

  walk_t       walks      [WALKS];
  int          alloc_order[    $];
  int          done_due   [WALKS];
  int          cycle;
  int unsigned checks;
  int unsigned errors;

  // Pages known to be in the TLB: VA page base and fill cycle
  typedef struct {
    logic [VPN_W-1:0]  vpn;
    lcr_level_e        level;
    logic              global_page;
    logic [ASID_W-1:0] asid;
    int                cycle;
  } page_t;
  page_t                        installed                                              [    $];
  int                           installs;

  logic         [    VPN_W-1:0] pool                                                   [PAGES];
  int                           pool_size;
  int                           p_ready;
  int                           p_req;
  logic                         sfence_pending;
  int                           sfence_cycle;
  int                           drained_from;
  lcr_sfence_t                  sfence_q;

  int unsigned                  cov_hit;
  int unsigned                  cov_bypass;
  int unsigned                  cov_pf;
  int unsigned                  cov_af;
  int unsigned                  cov_merge;
  int unsigned                  cov_retry;
  int unsigned                  cov_full;
  int unsigned                  cov_ooo;
  int unsigned                  cov_stale;
  int unsigned                  cov_levels                                             [    4];
  int unsigned                  cov_fence                                              [    4];
  int unsigned                  cov_global_kept;
  int unsigned                  cov_evict;
  int unsigned                  cov_overlap;

  logic                         directed_req;  // lookups driven by a directed case
  logic         [    WALKS-1:0] walk_held;  // walks the walker model leaves unanswered
  lcr_tlb_rsp_t [TLB_PORTS-1:0] seen;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [VPN_W-1:0] level_mask(lcr_level_e level);
    case (level)
      LEVEL_4K: return '1;
      LEVEL_2M: return {{(VPN_W - 9) {1'b1}}, 9'h0};
      LEVEL_1G: return {{(VPN_W - 18) {1'b1}}, 18'h0};
      default:  return {{(VPN_W - 27) {1'b1}}, 27'h0};
    endcase
  endfunction

  // VPN bits below the page size
  function automatic logic [VPN_W-1:0] offset_in(logic [VPN_W-1:0] vpn, lcr_level_e level);
    return vpn & ~level_mask(level);
  endfunction

  // Entry level as stored: a 512 GiB leaf is kept as its 1 GiB piece
  function automatic lcr_level_e stored_level(lcr_level_e level);
    return level == LEVEL_512G ? LEVEL_1G : level;
  endfunction

  function automatic logic translated(lcr_csr_t c);
    return c.satp_mode != SATP_BARE && data_priv(c) != PRIV_M;
  endfunction

  function automatic int find_installed(logic [VPN_W-1:0] vpn, lcr_csr_t c);
    foreach (installed[i])
    if ((installed[i].vpn & level_mask(
            installed[i].level
        )) == (vpn & level_mask(
            installed[i].level
        )) && (installed[i].global_page || installed[i].asid == c.asid))
      return i;
    return -1;
  endfunction

  // Overlap at the larger page size, in address spaces that can hit both
  function automatic logic overlaps(page_t a, page_t b);
    lcr_level_e larger = a.level > b.level ? a.level : b.level;
    return (a.vpn & level_mask(
        larger
    )) == (b.vpn & level_mask(
        larger
    )) && (a.global_page || b.global_page || a.asid == b.asid);
  endfunction

  // Fence match on a stored page
  function automatic logic fence_hits(page_t p, lcr_sfence_t f, logic piece);
    logic addr_match;
    logic asid_match = !p.global_page && p.asid == f.asid;
    if (piece) addr_match = p.vpn[35:27] == f.vaddr[47:39];
    else addr_match = (p.vpn & level_mask(p.level)) == (f.vaddr[47:12] & level_mask(p.level));
    if (f.rs1_zero && f.rs2_zero) return 1'b1;
    if (f.rs1_zero) return asid_match;
    if (f.rs2_zero) return addr_match;
    return addr_match && asid_match;
  endfunction

  logic [TLB_PORTS-1:0] piece_of;

  // LOOKUP STIMULUS
  function automatic va_t make_va(logic [VPN_W-1:0] vpn);
    va_t va = {{16{vpn[35]}}, vpn, 12'(($urandom_range(511)) * 8)};
    if (csr.satp_mode == SATP_SV39) va[63:39] = {25{vpn[26]}};
    if (chance(3)) va[63] = ~va[63];
    return va;
  endfunction

  task automatic drive_lookups();
    if (directed_req) return;
    for (int p = 0; p < TLB_PORTS; p++) begin
      req[p] = '0;
      if (!chance(p_req)) continue;
      req[p].valid = 1'b1;
      req[p].vaddr = make_va(pool[$urandom_range(pool_size-1)]);
      if (p == 2) req[p].acc = chance(20) ? ACC_AMO : ACC_STORE;
      else req[p].acc = ACC_LOAD;
    end
    // Two ports on one page now and then
    if (chance(10)) req[1].vaddr = {req[0].vaddr[63:12], 12'h040};
  endtask

  // Walker answers one walk a cycle, out of order
  task automatic drive_walker();
    int pick = -1;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    for (int w = 0; w < WALKS; w++)
      if (walks[w].busy && walks[w].requested && walks[w].rsp_cycle < 0 && walks[w].due <= cycle && !walk_held[w])
        if (pick < 0 || chance(50)) pick = w;
    if (pick >= 0) begin
      leaf_t leaf = leaf_of(walks[pick].vpn, csr);
      walk_rsp_valid = 1'b1;
      walk_rsp.id = walk_id_t'(pick);
      walk_rsp.pte = leaf.pte;
      walk_rsp.level = leaf.level;
      walk_rsp.page_fault = leaf.page_fault;
      walk_rsp.access_fault = leaf.access_fault;
      if (alloc_order.size() > 0 && alloc_order[0] != pick) cov_ooo++;
    end
    walk_req_ready = chance(p_ready);
  endtask

  // CHECKS
  task automatic check_lookups();
    int new_alloc = -1;
    logic [VPN_W-1:0] new_vpn;
    for (int p = 0; p < TLB_PORTS; p++) begin
      lcr_tlb_rsp_t exp;
      logic [VPN_W-1:0] vpn = req[p].vaddr[47:12];
      checks++;
      if (!req[p].valid) begin
        if (rsp[p] != '0) fail($sformatf("port %0d answers without a request: %p", p, rsp[p]));
        continue;
      end
      exp = translate(req[p].vaddr, req[p].acc, csr);
      if (!translated(
              csr
          ) || exp.page_fault &&
              !(csr.satp_mode == SATP_SV39 ? (&req[p].vaddr[63:38] || ~|req[p].vaddr[63:38]) :
                (&req[p].vaddr[63:47] || ~|req[p].vaddr[63:47]))) begin
        // Bypass and non-canonical answer at once
        if (!rsp[p].hit || rsp[p].miss || (!exp.page_fault && !exp.access_fault && rsp[p].paddr != exp.paddr) ||
            rsp[p].page_fault != exp.page_fault ||
            rsp[p].access_fault != exp.access_fault)
          fail($sformatf(
               "port %0d va %h: hit %0b pa %h pf %0b af %0b, expected hit pa %h pf %0b af %0b",
               p,
               req[p].vaddr,
               rsp[p].hit,
               rsp[p].paddr,
               rsp[p].page_fault,
               rsp[p].access_fault,
               exp.paddr,
               exp.page_fault,
               exp.access_fault
               ));
        if (!translated(csr)) cov_bypass++;
        continue;
      end
      if (rsp[p].hit == rsp[p].miss) begin
        fail($sformatf("port %0d va %h: hit %0b miss %0b", p, req[p].vaddr, rsp[p].hit, rsp[p].miss
             ));
        continue;
      end
      if (rsp[p].hit) begin
        leaf_t leaf = leaf_of(vpn, csr);
        cov_hit++;
        cov_levels[leaf.level]++;
        if (exp.page_fault) cov_pf++;
        if (exp.access_fault) cov_af++;
        if (rsp[p].page_fault != exp.page_fault || rsp[p].access_fault != exp.access_fault ||
            (!exp.page_fault && !exp.access_fault && rsp[p].paddr != exp.paddr))
          fail($sformatf(
               "port %0d va %h acc %0d priv %0d sum %0b mxr %0b pte %h level %0d: pa %h pf %0b af %0b, expected pa %h pf %0b af %0b",
               p,
               req[p].vaddr,
               req[p].acc,
               data_priv(
                   csr
               ),
               csr.sum,
               csr.mxr,
               leaf.pte,
               leaf.level,
               rsp[p].paddr,
               rsp[p].page_fault,
               rsp[p].access_fault,
               exp.paddr,
               exp.page_fault,
               exp.access_fault
               ));
        continue;
      end

      // Miss: a page still known to be held must hit
      begin
        int i = find_installed(vpn, csr);
        if (i >= 0 && installed[i].cycle < cycle && installs <= int'(DTLB_ENTRIES))
          fail($sformatf(
               "port %0d va %h misses a page filled in cycle %0d",
               p,
               req[p].vaddr,
               installed[i].cycle
               ));
      end
      if (rsp[p].walk_full) begin
        int busy = 0;
        foreach (walks[w]) if (walks[w].busy) busy++;
        cov_full++;
        if (busy < int'(WALKS)) fail($sformatf("port %0d walk_full with %0d walks busy", p, busy));
      end else if (rsp[p].retry) begin
        cov_retry++;
      end else begin
        int w = int'(rsp[p].walk_id);
        if (walks[w].busy) begin
          if (walks[w].vpn != vpn || walks[w].stale)
            fail($sformatf(
                 "port %0d vpn %h merged into walk %0d of vpn %h stale %0b",
                 p,
                 vpn,
                 w,
                 walks[w].vpn,
                 walks[w].stale
                 ));
          else cov_merge++;
        end else if (new_alloc >= 0 && (new_alloc != w || new_vpn != vpn)) begin
          fail($sformatf(
               "port %0d allocated walk %0d in a cycle that already allocated walk %0d",
               p,
               w,
               new_alloc
               ));
        end else begin
          new_alloc = w;
          new_vpn   = vpn;
        end
      end
    end

    // Retry only when another port allocated
    for (int p = 0; p < TLB_PORTS; p++)
      if (req[p].valid && rsp[p].miss && rsp[p].retry && new_alloc < 0) begin
        checks++;
        fail($sformatf("port %0d retry with no allocation in the cycle", p));
      end

    // Two live walks never share a VPN
    if (new_alloc >= 0) begin
      foreach (walks[w])
      if (walks[w].busy && !walks[w].stale && walks[w].vpn == new_vpn)
        fail($sformatf("walk %0d allocated for vpn %h already walked by %0d", new_alloc, new_vpn, w
             ));
      walks[new_alloc].busy = 1'b1;
      walks[new_alloc].requested = 1'b0;
      walks[new_alloc].stale = 1'b0;
      walks[new_alloc].vpn = new_vpn;
      walks[new_alloc].alloc_cycle = cycle;
      walks[new_alloc].rsp_cycle = -1;
      alloc_order.push_back(new_alloc);
    end
  endtask

  task automatic check_walks();
    // Request in allocation order, once per walk
    if (walk_req_valid && walk_req_ready) begin
      int w = int'(walk_req.id);
      checks++;
      if (alloc_order.size() == 0 || alloc_order[0] != w || !walks[w].busy || walks[w].requested ||
          walks[w].vpn != walk_req.vpn)
        fail($sformatf("walk request id %0d vpn %h out of order or unknown", w, walk_req.vpn));
      else void'(alloc_order.pop_front());
      walks[w].requested = 1'b1;
      walks[w].due = cycle + 1 + $urandom_range(25);
    end

    // Done two cycles after the fill cycle
    if (walk_done.valid) begin
      int w = int'(walk_done.id);
      checks++;
      if (done_due[w] < 0) fail($sformatf("walk_done for id %0d with no response", w));
      else if (cycle != done_due[w])
        fail($sformatf("walk_done id %0d at cycle %0d, expected %0d", w, cycle, done_due[w]));
      done_due[w] = -1;
    end
    foreach (done_due[w])
      if (done_due[w] >= 0 && cycle > done_due[w]) begin
        fail($sformatf("no walk_done for id %0d", w));
        done_due[w] = -1;
      end
  endtask

  task automatic check_sfence();
    if (!sfence_done) return;
    checks++;
    if (!sfence_pending) begin
      fail("sfence_done_o without a fence");
      return;
    end
    if (drained_from < 0 || drained_from >= cycle) fail("sfence_done_o before the stores drained");
    sfence_pending = 1'b0;

    // The invalidation was in the previous cycle, and a fill in that cycle is dropped
    for (int i = installed.size() - 1; i >= 0; i--) begin
      logic piece = leaf_of(installed[i].vpn, csr).level == LEVEL_512G;
      if (installed[i].cycle == cycle - 1) begin
        installed.delete(i);
        continue;
      end
      if (fence_hits(installed[i], sfence_q, piece)) installed.delete(i);
      else if (sfence_q.rs1_zero && !sfence_q.rs2_zero && installed[i].global_page)
        cov_global_kept++;
    end
    foreach (walks[w])
      if (walks[w].busy && walks[w].alloc_cycle < cycle - 1) begin
        walks[w].stale = 1'b1;
        cov_stale++;
      end
    cov_fence[{sfence_q.rs1_zero, sfence_q.rs2_zero}]++;
  endtask

  // MODEL UPDATE
  task automatic update();
    if (walk_rsp_valid) begin
      int w = int'(walk_rsp.id);
      walks[w].rsp_cycle = cycle;
      done_due[w] = cycle + 3;
    end
    for (int w = 0; w < WALKS; w++) begin
      // Fill cycle: install and free the slot
      if (walks[w].busy && walks[w].rsp_cycle >= 0 && walks[w].rsp_cycle == cycle - 1) begin
        leaf_t leaf = leaf_of(walks[w].vpn, csr);
        lcr_tlb_rsp_t exp = translate({16'h0, walks[w].vpn, 12'h0}, ACC_LOAD, csr);
        logic fault_entry = leaf.page_fault || leaf.access_fault || !leaf.pte[PTE_V] ||
            (!leaf.pte[PTE_R] && !leaf.pte[PTE_X]) || (leaf.pte[PTE_W] && !leaf.pte[PTE_R]) ||
            leaf.pte[63:54] != 0 || (leaf.level == LEVEL_512G && csr.satp_mode == SATP_SV39) ||
            (leaf.level == LEVEL_2M && leaf.pte[18:10] != 0) || (leaf.level == LEVEL_1G && leaf.pte[27:10] != 0) ||
            (leaf.level == LEVEL_512G && leaf.pte[36:10] != 0);
        logic stale = walks[w].stale || (sfence_done && 1'b0);
        if (!stale) begin
          page_t pg;
          int removed = 0;
          pg.vpn = walks[w].vpn;
          pg.level = fault_entry ? LEVEL_4K : stored_level(leaf.level);
          pg.global_page = !fault_entry && leaf.pte[PTE_G];
          pg.asid = csr.asid;
          pg.cycle = cycle;

          // A failed-walk entry removes overlapping pages too, but is not tracked here
          for (int i = installed.size() - 1; i >= 0; i--)
          if (overlaps(installed[i], pg)) begin
            installed.delete(i);
            removed++;
          end
          if (!fault_entry) begin
            installed.push_back(pg);
            if (removed == 0) installs++;
            if (installs > int'(DTLB_ENTRIES)) cov_evict++;
          end
        end
        walks[w].busy = 1'b0;
      end
    end
    if (sfence_valid) begin
      sfence_pending = 1'b1;
      sfence_q = sfence;
      sfence_cycle = cycle;
      drained_from = -1;
    end else if (sfence_pending && stores_drained && drained_from < 0) begin
      drained_from = cycle;
    end
  endtask

  task automatic step();
    drive_lookups();
    drive_walker();
    @(negedge clk);
    // The fence takes effect in its done cycle, so the model applies it before it checks that cycle's lookups.
    check_sfence();
    check_lookups();
    check_walks();
    seen = rsp;
    @(posedge clk);
    update();
    cycle++;
    #1;
    sfence_valid = 1'b0;
  endtask

  task automatic quiesce();
    int start = cycle;
    p_req = 0;
    while (cycle - start < 2000) begin
      logic busy = sfence_pending;
      foreach (walks[w]) busy |= walks[w].busy;
      foreach (done_due[w]) busy |= done_due[w] >= 0;
      if (!busy) break;
      step();
    end
    repeat (4) step();
  endtask

  // Pool of pages: one per random 4 KiB page, a few sharing 2 MiB and 1 GiB regions
  task automatic new_pool(int size);
    pool_size = size;
    for (int i = 0; i < size; i++) begin
      logic [VPN_W-1:0] vpn = {$urandom, $urandom};
      if (csr.satp_mode == SATP_SV39) vpn[35:27] = {9{vpn[26]}};
      if (i > 0 && chance(30)) vpn[35:9] = pool[i-1][35:9];
      if (i > 0 && chance(10)) vpn[35:18] = pool[i-1][35:18];
      pool[i] = vpn;
    end
  endtask

  task automatic set_csr(lcr_priv_e priv, lcr_satp_mode_e mode, logic [ASID_W-1:0] asid);
    csr.priv = priv;
    csr.mprv = 1'b0;
    csr.mpp = PRIV_U;
    csr.sum = chance(50);
    csr.mxr = chance(50);
    csr.satp_mode = mode;
    csr.asid = asid;
  endtask

  task automatic fence(logic rs1_zero, logic rs2_zero, va_t va, logic [ASID_W-1:0] asid,
                       int drain_delay);
    sfence.rs1_zero = rs1_zero;
    sfence.rs2_zero = rs2_zero;
    sfence.vaddr = va;
    sfence.asid = asid;
    sfence_valid = 1'b1;
    stores_drained = 1'b0;
    for (int i = 0; i < drain_delay; i++) step();
    stores_drained = 1'b1;
    while (sfence_pending || sfence_valid) step();
  endtask

  task automatic traffic(int cycles);
    p_req = 60;
    repeat (cycles) step();
  endtask

  // PAGE-SIZE OVERLAP
  localparam int unsigned TOUCH_TRIES = 8;
  localparam int unsigned FILL_TIMEOUT = 200;

  function automatic pa_t page_pa(logic [PPN_W-1:0] ppn, lcr_level_e level, va_t va);
    return {ppn | PPN_W'(offset_in(va[47:12], level)), va[11:0]};
  endfunction

  task automatic remap(va_t va, lcr_level_e span, lcr_level_e level, logic [PPN_W-1:0] ppn,
                       logic global_page);
    remap_t m;
    m.vpn = va[47:12] & level_mask(span);
    m.span = span;
    m.leaf.level = level;
    m.leaf.page_fault = 1'b0;
    m.leaf.access_fault = 1'b0;
    m.leaf.pte = '0;
    m.leaf.pte[PTE_V] = 1'b1;
    m.leaf.pte[PTE_R] = 1'b1;
    m.leaf.pte[PTE_W] = 1'b1;
    m.leaf.pte[PTE_G] = global_page;
    m.leaf.pte[PTE_A] = 1'b1;
    m.leaf.pte[PTE_D] = 1'b1;
    m.leaf.pte[53:10] = ppn;
    remaps.push_back(m);
  endtask

  // Loads of load_va on both load pipes and a store to store_va, for one cycle
  task automatic probe(va_t load_va, va_t store_va);
    req = '0;
    for (int p = 0; p < TLB_PORTS; p++) begin
      req[p].valid = 1'b1;
      req[p].vaddr = p == 2 ? store_va : load_va + 64'(8 * p);
      req[p].acc   = p == 2 ? ACC_STORE : ACC_LOAD;
    end
    step();
  endtask

  task automatic expect_hit(int port, pa_t pa, string what);
    checks++;
    if (!seen[port].hit || seen[port].miss || seen[port].page_fault || seen[port].access_fault ||
        seen[port].paddr != pa)
      fail($sformatf(
           "%s: port %0d va %h hit %0b miss %0b pa %h pf %0b af %0b, expected hit pa %h",
           what,
           port,
           req[port].vaddr,
           seen[port].hit,
           seen[port].miss,
           seen[port].paddr,
           seen[port].page_fault,
           seen[port].access_fault,
           pa
           ));
  endtask

  task automatic expect_miss(int port, string what);
    checks++;
    if (seen[port].hit || !seen[port].miss)
      fail($sformatf(
           "%s: port %0d va %h hit %0b miss %0b pa %h, expected miss",
           what,
           port,
           req[port].vaddr,
           seen[port].hit,
           seen[port].miss,
           seen[port].paddr
           ));
  endtask

  // Miss on port 0 that allocated a walk, whose ID is returned
  task automatic expect_walk(string what, output int id);
    expect_miss(0, what);
    checks++;
    if (seen[0].retry || seen[0].walk_full) fail($sformatf("%s: port 0 got no walk", what));
    id = int'(seen[0].walk_id);
  endtask

  // Returns in the cycle after the fill cycle of walk id
  task automatic wait_fill(int id);
    int start = cycle;
    req = '0;
    while (walks[id].busy && cycle - start < int'(FILL_TIMEOUT)) step();
    checks++;
    if (walks[id].busy) fail($sformatf("walk %0d never filled", id));
  endtask

  task automatic touch(va_t va);
    for (int i = 0; i < int'(TOUCH_TRIES); i++) begin
      probe(va, va + 16);
      if (seen[0].hit) break;
      req = '0;
      quiesce();
    end
    req = '0;
  endtask

  // Larger leaf filled over a cached smaller page after the tables changed without a fence
  task automatic overlap_grow(va_t cached_va, va_t walk_va, lcr_level_e small_level,
                              lcr_level_e large_level, logic small_global,
                              logic [ASID_W-1:0] walk_asid, logic [PPN_W-1:0] small_ppn,
                              logic [PPN_W-1:0] large_ppn);
    int id;
    $display("overlap: level %0d over cached level %0d at va %h", large_level, small_level,
             cached_va);

    remap(cached_va, small_level, small_level, small_ppn, small_global);
    touch(cached_va);
    probe(cached_va, cached_va + 16);
    for (int p = 0; p < TLB_PORTS; p++)
      expect_hit(p, page_pa(small_ppn, small_level, req[p].vaddr), "cached page");

    remap(cached_va, large_level, large_level, large_ppn, 1'b0);
    csr.asid = walk_asid;
    probe(walk_va, walk_va + 16);
    expect_walk("miss in the remapped region", id);
    wait_fill(id);

    probe(cached_va, walk_va);
    for (int p = 0; p < TLB_PORTS; p++)
      expect_hit(p, page_pa(large_ppn, large_level, req[p].vaddr), "lookup after the larger fill");
    cov_overlap++;
    req = '0;
    quiesce();
  endtask

  // 4 KiB piece filled inside a cached larger page by a walk that was in flight when the tables changed
  task automatic overlap_shrink(va_t cached_va, va_t walk_va, lcr_level_e large_level,
                                logic [PPN_W-1:0] large_ppn, logic [PPN_W-1:0] small_ppn);
    int parked;
    int id;
    logic [PPN_W-1:0] piece_ppn;
    $display("overlap: 4 KiB piece in cached level %0d at va %h", large_level, cached_va);

    // Park a walk in the large page
    remap(cached_va, large_level, large_level, large_ppn, 1'b0);
    walk_held = '1;
    probe(walk_va, walk_va + 16);
    expect_walk("parked walk", parked);

    // Cache the large page
    probe(cached_va, cached_va + 16);
    expect_walk("walk of the large page", id);
    walk_held[id] = 1'b0;
    wait_fill(id);
    probe(cached_va, cached_va + 16);
    for (int p = 0; p < TLB_PORTS; p++)
      expect_hit(p, page_pa(large_ppn, large_level, req[p].vaddr), "cached page");

    // Remap to 4 KiB pages and answer the parked walk
    remap(cached_va, large_level, LEVEL_4K, small_ppn, 1'b0);
    walk_held = '0;
    wait_fill(parked);
    probe(cached_va, walk_va);
    expect_miss(0, "large page after the 4 KiB fill");
    expect_miss(1, "large page after the 4 KiB fill");
    piece_ppn = small_ppn | PPN_W'(offset_in(walk_va[47:12], large_level));
    expect_hit(2, page_pa(piece_ppn, LEVEL_4K, walk_va), "4 KiB piece");
    req = '0;
    quiesce();

    touch(cached_va);
    probe(cached_va, cached_va + 16);
    piece_ppn = small_ppn | PPN_W'(offset_in(cached_va[47:12], large_level));
    for (int p = 0; p < TLB_PORTS; p++)
      expect_hit(p, page_pa(piece_ppn, LEVEL_4K, req[p].vaddr), "walk again after the removal");
    cov_overlap++;
    req = '0;
    quiesce();
  endtask

  initial begin
    leaf_t huge_leaf;
    checks = 0;
    errors = 0;
    cycle = 0;
    installs = 0;
    table_salt = 1;
    huge_region = 9'h013;
    p_ready = 70;
    p_req = 0;
    sfence_pending = 1'b0;
    drained_from = -1;
    foreach (walks[w])
    walks[w] = '{
        busy: 0,
        requested: 0,
        stale: 0,
        vpn: '0,
        alloc_cycle: 0,
        rsp_cycle: -1,
        due: 0
    };
    foreach (done_due[w]) done_due[w] = -1;
    {cov_hit, cov_bypass, cov_pf, cov_af, cov_merge, cov_retry, cov_full, cov_ooo, cov_stale} = '0;
    {cov_global_kept, cov_evict, cov_overlap} = '0;
    directed_req = 1'b0;
    walk_held = '0;
    foreach (cov_levels[i]) cov_levels[i] = 0;
    foreach (cov_fence[i]) cov_fence[i] = 0;
    csr = '0;
    req = '0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    sfence_valid = 1'b0;
    sfence = '0;
    stores_drained = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Bare, M-mode and MPRV with MPP = M skip translation
    $display("directed: bypass");
    set_csr(PRIV_S, SATP_BARE, 16'h0);
    new_pool(16);
    traffic(200);
    set_csr(PRIV_M, SATP_SV39, 16'h5);
    traffic(200);
    csr.mprv = 1'b1;
    csr.mpp  = PRIV_M;
    traffic(200);

    // MPRV with MPP = S translates
    $display("directed: MPRV");
    csr.mpp = PRIV_S;
    new_pool(24);
    traffic(800);
    quiesce();
    fence(1'b1, 1'b1, '0, '0, 3);

    // Sv39 and Sv48 in S and U, with more pages than entries
    for (int round = 0; round < 8; round++) begin
      lcr_priv_e priv = round % 2 ? PRIV_U : PRIV_S;
      lcr_satp_mode_e mode = round % 4 < 2 ? SATP_SV39 : SATP_SV48;
      $display("random: round %0d mode %0d priv %0d", round, mode, priv);
      set_csr(priv, mode, 16'(round % 3 + 1));
      table_salt = round;
      new_pool(round >= 4 ? PAGES : 32);
      installs = 0;
      installed.delete();
      traffic(2000);
      // Fence by address, by ASID, by both, with walks in flight
      fence(1'b0, 1'b1, make_va(pool[$urandom_range(pool_size-1)]), csr.asid, $urandom_range(6));
      traffic(300);
      fence(1'b1, 1'b0, '0, csr.asid, $urandom_range(6));
      traffic(300);
      fence(1'b0, 1'b0, make_va(pool[$urandom_range(pool_size-1)]), csr.asid, $urandom_range(6));
      traffic(300);
      quiesce();
      fence(1'b1, 1'b1, '0, '0, $urandom_range(6));
      installed.delete();
      installs = 0;
    end

    // Two 1 GiB pieces of one Sv48 512 GiB leaf, removed together by an address fence
    $display("directed: 512 GiB leaf");
    set_csr(PRIV_S, SATP_SV48, 16'h9);
    table_salt = 77;
    while (translate(
        {16'h0, huge_region, 39'h0}, ACC_LOAD, csr
    ).page_fault || translate(
        {16'h0, huge_region, 39'h0}, ACC_LOAD, csr
    ).access_fault)
    table_salt++;
    pool_size = 2;
    pool[0]   = {huge_region, 27'h0001234};
    pool[1]   = {huge_region, 27'h4005678};
    traffic(400);
    quiesce();
    checks++;
    huge_leaf = leaf_of(pool[0], csr);
    if (installed.size() < 2 && huge_leaf.pte[PTE_V]) fail("512 GiB pieces not both installed");
    fence(1'b0, 1'b1, make_va(pool[0]), 16'h9, 2);
    checks++;
    if (installed.size() != 0) fail("address fence left a 512 GiB piece in the model");
    p_req = 100;
    pool_size = 1;
    pool[0] = pool[1];
    step();
    for (int p = 0; p < TLB_PORTS; p++) begin
      checks++;
      if (req[p].valid && rsp[p].hit && translate(
              req[p].vaddr, req[p].acc, csr
          ).page_fault == 1'b0 && !rsp[p].page_fault)
        fail("the second 512 GiB piece still hits after an address fence at the first");
    end
    quiesce();

    // Page tables changed without a fence, in both directions of page size
    $display("directed: page-size overlap");
    fence(1'b1, 1'b1, '0, '0, 1);
    installed.delete();
    installs = 0;
    set_csr(PRIV_S, SATP_SV39, 16'h21);
    directed_req = 1'b1;
    overlap_grow(64'h1_4345_6128, 64'h1_6100_0040, LEVEL_4K, LEVEL_1G, 1'b0, 16'h21, 44'h00C35A7B,
                 44'h0AB40000);
    overlap_grow(64'h2_0A12_3208, 64'h2_0A0F_F010, LEVEL_4K, LEVEL_2M, 1'b1, 16'h22, 44'h0005E1D3,
                 44'h00073E00);
    overlap_grow(64'h3_0123_4560, 64'h3_3FE0_1000, LEVEL_2M, LEVEL_1G, 1'b0, 16'h22, 44'h00123400,
                 44'h0AC00000);
    overlap_shrink(64'h5_1234_5670, 64'h5_2ABC_D018, LEVEL_1G, 44'h0BC40000, 44'h07F00000);
    overlap_shrink(64'h6_0040_1238, 64'h6_005F_F100, LEVEL_2M, 44'h00316200, 44'h00ABCE00);
    directed_req = 1'b0;
    fence(1'b1, 1'b1, '0, '0, 1);
    remaps.delete();
    installed.delete();

    $display("hits %0d bypass %0d page faults %0d access faults %0d", cov_hit, cov_bypass, cov_pf,
             cov_af);
    $display("levels 4K %0d 2M %0d 1G %0d 512G %0d", cov_levels[0], cov_levels[1], cov_levels[2],
             cov_levels[3]);
    $display(
        "merge %0d retry %0d walk_full %0d out-of-order %0d stale %0d evict %0d global kept %0d",
        cov_merge, cov_retry, cov_full, cov_ooo, cov_stale, cov_evict, cov_global_kept);
    $display("fences all %0d asid %0d addr %0d both %0d", cov_fence[3], cov_fence[2], cov_fence[1],
             cov_fence[0]);
    $display("page-size overlap %0d", cov_overlap);
    if (cov_hit == 0 || cov_bypass == 0 || cov_pf == 0 || cov_af == 0 || cov_merge == 0 || cov_retry == 0 ||
        cov_full == 0 || cov_ooo == 0 || cov_stale == 0 || cov_evict == 0 || cov_levels[0] == 0 ||
        cov_levels[1] == 0 || cov_levels[2] == 0 || cov_levels[3] == 0 || cov_overlap == 0)
      fail("a case of the test plan was never reached");
    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
