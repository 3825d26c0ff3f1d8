// Top-level testbench of the load-store unit.
module tb_lsu;
  import lcr_pkg::*;
  import lcr_ref_pkg::*;
  import lsu_tb_pkg::*;
  import lsu_vec_pkg::*;

  // Each test task carries no_inline_task, so that Verilator makes it a function of its own, which
  // the C++ build can compile beside the others. Verilator flags such a task as IMPURE because it
  // touches testbench variables, which is intended here.
  // verilator lint_off IMPURE

  localparam int unsigned STALL_CYCLES = 20_000;

  logic                               clk;
  logic                               rst_n;
  logic                               presetn;
  longint unsigned                    max_cycles;

  // DUT SIGNALS
  lcr_disp_t       [  DISPATCH_W-1:0] disp;
  logic                               disp_ready;
  lq_idx_t         [  DISPATCH_W-1:0] disp_lq_idx;
  sq_idx_t         [  DISPATCH_W-1:0] disp_sq_idx;
  logic            [    LQ_CNT_W-1:0] lq_free;
  logic            [    SQ_CNT_W-1:0] sq_free;
  logic            [    LD_PIPES-1:0] ld_issue_valid;
  logic            [    LD_PIPES-1:0] ld_issue_ready;
  lcr_ld_issue_t   [    LD_PIPES-1:0] ld_issue;
  logic                               sta_issue_valid;
  logic                               sta_issue_ready;
  lcr_sta_issue_t                     sta_issue;
  logic                               std_issue_valid;
  logic                               std_issue_ready;
  lcr_std_issue_t                     std_issue;
  logic                               vop_issue_valid;
  logic                               vop_issue_ready;
  lcr_vop_issue_t                     vop_issue;
  logic            [    LD_PIPES-1:0] ld_wakeup_valid;
  rob_idx_t        [    LD_PIPES-1:0] ld_wakeup_rob_idx;
  logic            [    LD_PIPES-1:0] ld_cancel_valid;
  rob_idx_t        [    LD_PIPES-1:0] ld_cancel_rob_idx;
  logic            [    LD_PIPES-1:0] ld_wb_valid;
  lcr_ld_wb_t      [    LD_PIPES-1:0] ld_wb;
  logic            [    LD_PIPES-1:0] ld_late_cancel_valid;
  rob_idx_t        [    LD_PIPES-1:0] ld_late_cancel_rob_idx;
  logic            [             1:0] st_done_valid;
  lcr_st_done_t    [             1:0] st_done;
  logic                               op_done_valid;
  lcr_op_done_t                       op_done;
  rob_idx_t                           rob_head;
  logic            [             2:0] commit_lq_cnt;
  logic            [             1:0] commit_sq_cnt;
  logic                               head_fault_valid;
  lcr_head_fault_t                    head_fault;
  logic                               nonspec_req;
  rob_idx_t                           nonspec_rob_idx;
  logic                               nonspec_gnt;
  logic                               flush_valid;
  rob_idx_t                           flush_rob_idx;
  logic                               ordrep_valid;
  rob_idx_t                           ordrep_rob_idx;
  logic                               sfence_valid;
  lcr_sfence_t                        sfence;
  logic                               sfence_done;
  logic                               walk_req_valid;
  logic                               walk_req_ready;
  lcr_walk_req_t                      walk_req;
  logic                               walk_rsp_valid;
  lcr_walk_rsp_t                      walk_rsp;
  logic                               vrf_rd_valid;
  logic                               vrf_rd_ready;
  lcr_vrf_rd_req_t                    vrf_rd;
  logic                               vrf_rd_rsp_valid;
  logic            [        VLEN-1:0] vrf_rd_rsp_data;
  logic                               vrf_wr_valid;
  lcr_vrf_wr_t                        vrf_wr;
  logic                               acq_valid;
  logic                               acq_ready;
  lcr_acq_t                           acq;
  logic                               gnt_valid;
  logic                               gnt_ready;
  lcr_gnt_t                           gnt;
  logic                               gack_valid;
  logic                               gack_ready;
  lcr_gack_t                          gack;
  logic                               prb_valid;
  logic                               prb_ready;
  lcr_prb_t                           prb;
  logic                               pack_valid;
  logic                               pack_ready;
  lcr_pack_t                          pack;
  logic                               rel_valid;
  logic                               rel_ready;
  lcr_rel_t                           rel;
  logic                               rack_valid;
  logic                               rack_ready;
  lcr_rack_t                          rack;
  logic                               link_reset_req;
  logic                               link_reset_ack;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic            [  APB_ADDR_W-1:0] paddr;
  logic            [  APB_DATA_W-1:0] pwdata;
  logic            [APB_DATA_W/8-1:0] pstrb;
  logic            [             2:0] pprot;
  logic                               pready;
  logic            [  APB_DATA_W-1:0] prdata;
  logic                               pslverr;
  logic                               err_irq;
  logic                               rob_idle;
  int unsigned                        walks_open;
  int unsigned                        edges_out_of_reset;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (model != null) model.now = cycle;
  end

  // DUT
  lcr_lsu u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .disp_i                  (disp),
      .disp_ready_o            (disp_ready),
      .disp_lq_idx_o           (disp_lq_idx),
      .disp_sq_idx_o           (disp_sq_idx),
      .lq_free_o               (lq_free),
      .sq_free_o               (sq_free),
      .ld_issue_valid_i        (ld_issue_valid),
      .ld_issue_ready_o        (ld_issue_ready),
      .ld_issue_i              (ld_issue),
      .sta_issue_valid_i       (sta_issue_valid),
      .sta_issue_ready_o       (sta_issue_ready),
      .sta_issue_i             (sta_issue),
      .std_issue_valid_i       (std_issue_valid),
      .std_issue_ready_o       (std_issue_ready),
      .std_issue_i             (std_issue),
      .vop_issue_valid_i       (vop_issue_valid),
      .vop_issue_ready_o       (vop_issue_ready),
      .vop_issue_i             (vop_issue),
      .ld_wakeup_valid_o       (ld_wakeup_valid),
      .ld_wakeup_rob_idx_o     (ld_wakeup_rob_idx),
      .ld_cancel_valid_o       (ld_cancel_valid),
      .ld_cancel_rob_idx_o     (ld_cancel_rob_idx),
      .ld_wb_valid_o           (ld_wb_valid),
      .ld_wb_o                 (ld_wb),
      .ld_late_cancel_valid_o  (ld_late_cancel_valid),
      .ld_late_cancel_rob_idx_o(ld_late_cancel_rob_idx),
      .st_done_valid_o         (st_done_valid),
      .st_done_o               (st_done),
      .op_done_valid_o         (op_done_valid),
      .op_done_o               (op_done),
      .rob_head_i              (rob_head),
      .commit_lq_cnt_i         (commit_lq_cnt),
      .commit_sq_cnt_i         (commit_sq_cnt),
      .head_fault_valid_o      (head_fault_valid),
      .head_fault_o            (head_fault),
      .nonspec_req_o           (nonspec_req),
      .nonspec_rob_idx_o       (nonspec_rob_idx),
      .nonspec_gnt_i           (nonspec_gnt),
      .flush_valid_i           (flush_valid),
      .flush_rob_idx_i         (flush_rob_idx),
      .ordrep_valid_o          (ordrep_valid),
      .ordrep_rob_idx_o        (ordrep_rob_idx),
      .csr_i                   (csr),
      .sfence_valid_i          (sfence_valid),
      .sfence_i                (sfence),
      .sfence_done_o           (sfence_done),
      .walk_req_valid_o        (walk_req_valid),
      .walk_req_ready_i        (walk_req_ready),
      .walk_req_o              (walk_req),
      .walk_rsp_valid_i        (walk_rsp_valid),
      .walk_rsp_i              (walk_rsp),
      .vrf_rd_valid_o          (vrf_rd_valid),
      .vrf_rd_ready_i          (vrf_rd_ready),
      .vrf_rd_o                (vrf_rd),
      .vrf_rd_rsp_valid_i      (vrf_rd_rsp_valid),
      .vrf_rd_rsp_data_i       (vrf_rd_rsp_data),
      .vrf_wr_valid_o          (vrf_wr_valid),
      .vrf_wr_o                (vrf_wr),
      .acq_valid_o             (acq_valid),
      .acq_ready_i             (acq_ready),
      .acq_o                   (acq),
      .gnt_valid_i             (gnt_valid),
      .gnt_ready_o             (gnt_ready),
      .gnt_i                   (gnt),
      .gack_valid_o            (gack_valid),
      .gack_ready_i            (gack_ready),
      .gack_o                  (gack),
      .prb_valid_i             (prb_valid),
      .prb_ready_o             (prb_ready),
      .prb_i                   (prb),
      .pack_valid_o            (pack_valid),
      .pack_ready_i            (pack_ready),
      .pack_o                  (pack),
      .rel_valid_o             (rel_valid),
      .rel_ready_i             (rel_ready),
      .rel_o                   (rel),
      .rack_valid_i            (rack_valid),
      .rack_ready_o            (rack_ready),
      .rack_i                  (rack),
      .link_reset_req_o        (link_reset_req),
      .link_reset_ack_i        (link_reset_ack),
      .presetn_i               (presetn),
      .psel_i                  (psel),
      .penable_i               (penable),
      .pwrite_i                (pwrite),
      .paddr_i                 (paddr),
      .pwdata_i                (pwdata),
      .pstrb_i                 (pstrb),
      .pprot_i                 (pprot),
      .pready_o                (pready),
      .prdata_o                (prdata),
      .pslverr_o               (pslverr),
      .err_irq_o               (err_irq)
  );

  // BUS-FUNCTIONAL MODELS
  lsu_rob u_rob (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .disp_o               (disp),
      .disp_ready_i         (disp_ready),
      .disp_lq_idx_i        (disp_lq_idx),
      .disp_sq_idx_i        (disp_sq_idx),
      .lq_free_i            (lq_free),
      .sq_free_i            (sq_free),
      .ld_valid_o           (ld_issue_valid),
      .ld_ready_i           (ld_issue_ready),
      .ld_o                 (ld_issue),
      .sta_valid_o          (sta_issue_valid),
      .sta_ready_i          (sta_issue_ready),
      .sta_o                (sta_issue),
      .std_valid_o          (std_issue_valid),
      .std_ready_i          (std_issue_ready),
      .std_o                (std_issue),
      .vop_valid_o          (vop_issue_valid),
      .vop_ready_i          (vop_issue_ready),
      .vop_o                (vop_issue),
      .wakeup_valid_i       (ld_wakeup_valid),
      .wakeup_rob_idx_i     (ld_wakeup_rob_idx),
      .cancel_valid_i       (ld_cancel_valid),
      .cancel_rob_idx_i     (ld_cancel_rob_idx),
      .wb_valid_i           (ld_wb_valid),
      .wb_i                 (ld_wb),
      .late_cancel_valid_i  (ld_late_cancel_valid),
      .late_cancel_rob_idx_i(ld_late_cancel_rob_idx),
      .st_done_valid_i      (st_done_valid),
      .st_done_i            (st_done),
      .op_done_valid_i      (op_done_valid),
      .op_done_i            (op_done),
      .rob_head_o           (rob_head),
      .commit_lq_cnt_o      (commit_lq_cnt),
      .commit_sq_cnt_o      (commit_sq_cnt),
      .head_fault_valid_i   (head_fault_valid),
      .head_fault_i         (head_fault),
      .nonspec_req_i        (nonspec_req),
      .nonspec_rob_idx_i    (nonspec_rob_idx),
      .nonspec_gnt_o        (nonspec_gnt),
      .flush_valid_o        (flush_valid),
      .flush_rob_idx_o      (flush_rob_idx),
      .ordrep_valid_i       (ordrep_valid),
      .ordrep_rob_idx_i     (ordrep_rob_idx),
      .sfence_valid_o       (sfence_valid),
      .sfence_o             (sfence),
      .sfence_done_i        (sfence_done),
      .idle_o               (rob_idle)
  );

  lsu_walker u_walker (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (walk_req_valid),
      .req_ready_o  (walk_req_ready),
      .req_i        (walk_req),
      .rsp_valid_o  (walk_rsp_valid),
      .rsp_o        (walk_rsp),
      .outstanding_o(walks_open)
  );

  lsu_l2 u_l2 (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .acq_valid_i     (acq_valid),
      .acq_ready_o     (acq_ready),
      .acq_i           (acq),
      .gnt_valid_o     (gnt_valid),
      .gnt_ready_i     (gnt_ready),
      .gnt_o           (gnt),
      .gack_valid_i    (gack_valid),
      .gack_ready_o    (gack_ready),
      .gack_i          (gack),
      .prb_valid_o     (prb_valid),
      .prb_ready_i     (prb_ready),
      .prb_o           (prb),
      .pack_valid_i    (pack_valid),
      .pack_ready_o    (pack_ready),
      .pack_i          (pack),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_i           (rel),
      .rack_valid_o    (rack_valid),
      .rack_ready_i    (rack_ready),
      .rack_o          (rack),
      .link_reset_req_i(link_reset_req),
      .link_reset_ack_o(link_reset_ack)
  );

  lsu_vrf u_vrf (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rd_valid_i    (vrf_rd_valid),
      .rd_ready_o    (vrf_rd_ready),
      .rd_i          (vrf_rd),
      .rd_rsp_valid_o(vrf_rd_rsp_valid),
      .rd_rsp_data_o (vrf_rd_rsp_data),
      .wr_valid_i    (vrf_wr_valid),
      .wr_i          (vrf_wr)
  );

  lsu_apb u_apb (
      .clk_i    (clk),
      .presetn_i(presetn),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr),
      .err_irq_i(err_irq)
  );

  lsu_ram_access u_ram_access (.clk_i(clk));

  // VECTOR DESCRIPTORS AT DISPATCH
  lsu_vec_legal u_vec_legal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .disp_i      (disp),
      .disp_ready_i(disp_ready)
  );

  // HANDSHAKES DRIVEN BY THE LSU
  lsu_hs_check #(
      .WIDTH($bits(lcr_acq_t)),
      .NAME ("acquire")
  ) u_acq_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (!link_reset_req),
      .valid_i  (acq_valid),
      .ready_i  (acq_ready),
      .payload_i(acq)
  );

  lsu_hs_check #(
      .WIDTH($bits(lcr_gack_t)),
      .NAME ("grant-ack")
  ) u_gack_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (!link_reset_req),
      .valid_i  (gack_valid),
      .ready_i  (gack_ready),
      .payload_i(gack)
  );

  lsu_hs_check #(
      .WIDTH($bits(lcr_pack_t)),
      .NAME ("probe answer")
  ) u_pack_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (!link_reset_req),
      .valid_i  (pack_valid),
      .ready_i  (pack_ready),
      .payload_i(pack)
  );

  lsu_hs_check #(
      .WIDTH($bits(lcr_rel_t)),
      .NAME ("release")
  ) u_rel_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (!link_reset_req),
      .valid_i  (rel_valid),
      .ready_i  (rel_ready),
      .payload_i(rel)
  );

  lsu_hs_check #(
      .WIDTH($bits(lcr_walk_req_t)),
      .NAME ("walk request")
  ) u_walk_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (1'b1),
      .valid_i  (walk_req_valid),
      .ready_i  (walk_req_ready),
      .payload_i(walk_req)
  );

  lsu_hs_check #(
      .WIDTH($bits(lcr_vrf_rd_req_t)),
      .NAME ("register read")
  ) u_vrf_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enable_i (1'b1),
      .valid_i  (vrf_rd_valid),
      .ready_i  (vrf_rd_ready),
      .payload_i(vrf_rd)
  );

  // OUTPUTS IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !(disp_ready || ld_issue_ready != 0 || sta_issue_ready || std_issue_ready ||
              vop_issue_ready),
          "issue or dispatch ready in reset");
      check(
          !(ld_wakeup_valid != 0 || ld_cancel_valid != 0 || ld_wb_valid != 0 ||
              ld_late_cancel_valid != 0 ||
              st_done_valid != 0 || op_done_valid || head_fault_valid || nonspec_req ||
              ordrep_valid || sfence_done || walk_req_valid || vrf_rd_valid || vrf_wr_valid),
          "valid output in reset");
      check(
          !(acq_valid || gack_valid || pack_valid || rel_valid || gnt_ready || prb_ready ||
              rack_ready),
          "link valid or ready in reset");
    end else begin
      check(!$isunknown(
            {
              disp_ready,
              ld_issue_ready,
              sta_issue_ready,
              std_issue_ready,
              ld_wakeup_valid,
              ld_cancel_valid,
              ld_wb_valid,
              ld_late_cancel_valid,
              st_done_valid,
              op_done_valid,
              head_fault_valid,
              nonspec_req,
              ordrep_valid,
              sfence_done,
              walk_req_valid,
              vrf_rd_valid,
              vrf_wr_valid,
              acq_valid,
              gack_valid,
              pack_valid,
              rel_valid,
              gnt_ready,
              prb_ready,
              rack_ready,
              link_reset_req
            }
            ), "control output unknown out of reset");
      // Ready is registered, so the first edge with rst_ni high still sees it low.
      if (edges_out_of_reset >= 2) check(std_issue_ready, "store-data ready low out of reset");
    end
    edges_out_of_reset = rst_n ? edges_out_of_reset + 1 : 0;
  end

  // COVER POINTS
  lsu_cover u_cover (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .disp_i            (disp),
      .disp_ready_i      (disp_ready),
      .ld_issue_valid_i  (ld_issue_valid),
      .ld_issue_ready_i  (ld_issue_ready),
      .ld_wakeup_valid_i (ld_wakeup_valid),
      .ld_cancel_valid_i (ld_cancel_valid),
      .ld_wb_valid_i     (ld_wb_valid),
      .ld_wb_i           (ld_wb),
      .st_done_valid_i   (st_done_valid),
      .op_done_valid_i   (op_done_valid),
      .op_done_i         (op_done),
      .commit_lq_cnt_i   (commit_lq_cnt),
      .commit_sq_cnt_i   (commit_sq_cnt),
      .head_fault_valid_i(head_fault_valid),
      .head_fault_i      (head_fault),
      .flush_valid_i     (flush_valid),
      .ordrep_valid_i    (ordrep_valid),
      .sfence_valid_i    (sfence_valid),
      .sfence_done_i     (sfence_done),
      .walk_rsp_valid_i  (walk_rsp_valid),
      .walk_rsp_i        (walk_rsp),
      .walks_open_i      (walks_open),
      .acq_valid_i       (acq_valid),
      .acq_ready_i       (acq_ready),
      .acq_i             (acq),
      .gnt_valid_i       (gnt_valid),
      .gnt_ready_i       (gnt_ready),
      .gnt_i             (gnt),
      .prb_valid_i       (prb_valid),
      .prb_ready_i       (prb_ready),
      .pack_valid_i      (pack_valid),
      .pack_i            (pack),
      .rel_valid_i       (rel_valid),
      .rel_i             (rel),
      .rack_valid_i      (rack_valid),
      .link_reset_req_i  (link_reset_req),
      .link_reset_ack_i  (link_reset_ack),
      .presetn_i         (presetn),
      .nonspec_req_i     (nonspec_req),
      .nonspec_gnt_i     (nonspec_gnt)
  );

  // PROGRAM BUILDING
  function automatic ref_op push(ref_op op, int gap = -1);
    op.seq = program_ops.size();
    op.gap = (gap >= 0) ? gap : urange(0, gap_max);
    program_ops.push_back(op);
    return op;
  endfunction

  function automatic ref_op load(longint unsigned va, int bytes, bit zero_ext = 0, int delay = -1,
                                 int gap = -1);
    ref_op op = new();
    op.kind = K_LOAD;
    op.size = lcr_size_e'($clog2(bytes));
    op.zero_ext = zero_ext;
    op.imm = 12'($urandom);
    op.base = va - {{52{op.imm[11]}}, op.imm};
    op.issue_delay = delay;
    return push(op, gap);
  endfunction

  function automatic ref_op store(longint unsigned va, int bytes, longint unsigned data,
                                  int delay = -1, int gap = -1);
    ref_op op = new();
    op.kind = K_STORE;
    op.size = lcr_size_e'($clog2(bytes));
    op.imm = 12'($urandom);
    op.base = va - {{52{op.imm[11]}}, op.imm};
    op.data = data;
    op.issue_delay = delay;
    return push(op, gap);
  endfunction

  function automatic ref_op fence(bit [3:0] pred, bit [3:0] succ, bit tso = 0, bit fence_i = 0);
    ref_op op = new();
    op.kind = K_FENCE;
    op.pred = pred;
    op.succ = succ;
    op.tso = tso;
    op.fence_i = fence_i;
    return push(op);
  endfunction

  function automatic ref_op sfence_vma(bit rs1_zero, bit rs2_zero, longint unsigned va,
                                       bit [15:0] asid);
    ref_op op = new();
    op.kind = K_SFENCE;
    op.sfence.rs1_zero = rs1_zero;
    op.sfence.rs2_zero = rs2_zero;
    op.sfence.vaddr = va;
    op.sfence.asid = asid;
    return push(op);
  endfunction

  // MEMORY MAP
  localparam longint unsigned DATA_VA = 64'h4000_0000;
  localparam longint unsigned DATA_PA = 64'h8010_0000;
  localparam longint unsigned BIG_VA = 64'h4020_0000;
  localparam longint unsigned BIG_PA = 64'h8060_0000;
  localparam longint unsigned PTE_VA = 64'h4100_0000;
  localparam longint unsigned PTE_PA = 64'h8100_0000;
  localparam longint unsigned IO_VA = 64'h4200_0000;
  localparam longint unsigned IO_PA = 64'h1000_0000;
  localparam longint unsigned FAULT_VA = 64'h4300_0000;
  localparam longint unsigned PMP_PA = 64'h8020_0000;
  localparam bit [7:0] RWAD = 8'hc7;

  longint unsigned lines[$];  // VA of every line of the working set

  function automatic void new_memory();
    l2_mem = new();
    ref_memory = new();
    pages = new();
    model = new(ref_memory, pages);
  endfunction

  function automatic void set_csr(lcr_csr_t value);
    csr = value;
    model.csr = value;
  endfunction

  // S-mode Sv39: sixteen 4 KiB data pages, a 2 MiB page, the PTE page, a device page and
  // one page for each fault.
  function automatic void map_sv39();
    lcr_csr_t value = default_csr(PRIV_S, SATP_SV39);
    for (int i = 0; i < 16; i++) pages.map(DATA_VA + i * 4096, 0, DATA_PA + i * 4096, RWAD);
    pages.map(BIG_VA, 1, BIG_PA, RWAD);
    pages.map(PTE_VA, 0, PTE_PA, RWAD);
    pages.map(IO_VA, 0, IO_PA, RWAD);
    pages.map(FAULT_VA + 'h1000, 0, DATA_PA + 'h2_0000, 8'h43);  // read-only
    pages.map(FAULT_VA + 'h2000, 0, DATA_PA + 'h2_1000, 8'hd7);  // user page
    pages.map(FAULT_VA + 'h3000, 0, DATA_PA + 'h2_2000, 8'h87);  // A clear
    pages.map(FAULT_VA + 'h4000, 0, DATA_PA + 'h2_3000, 8'h47);  // D clear
    pages.map(FAULT_VA + 'h5000, 0, DATA_PA + 'h2_4000, RWAD);
    pages.inject(FAULT_VA + 'h5000, 0, 0, 1);  // walker access fault
    pages.map(FAULT_VA + 'h6000, 0, 64'h0, RWAD);  // no PMA region
    pages.map(FAULT_VA + 'h7000, 0, PMP_PA, RWAD);  // PMP denies
    pages.map(FAULT_VA + 'h20_0000, 1, DATA_PA + 'h1000, RWAD);  // misaligned superpage
    pages.map(FAULT_VA + 'h8000, 0, DATA_PA + 'h2_5000, RWAD);
    pages.inject(FAULT_VA + 'h8000, 0, 1, 0);  // walker page fault
    value.pmpaddr[0] = (PMP_PA >> 2) | 'h1ff;
    value.pmpcfg[0]  = 8'h18;
    set_csr(value);
    lines.delete();
    for (int i = 0; i < 16; i++)
    for (int l = 0; l < 4; l++) lines.push_back(DATA_VA + i * 4096 + l * 64 * 17);
    for (int l = 0; l < 8; l++) lines.push_back(BIG_VA + l * 64 * 97);
    foreach (lines[i]) probe_lines.push_back(pa_of(lines[i]) >> 6);
  endfunction

  function automatic longint unsigned pa_of(longint unsigned va);
    longint unsigned pa;
    void'(model.translate(va, ACC_LOAD, pa));
    return pa;
  endfunction

  // Odd words of some lines belong to other harts, whose writes the L2 model applies.
  function automatic void share_lines(int count);
    for (int i = 0; i < count && i < lines.size(); i++) begin
      longint unsigned line = pa_of(lines[i*3%lines.size()]) >> 6;
      shared_lines[line] = 1;
      for (int w = 1; w < 8; w += 2)
      for (int b = 0; b < 8; b++) model.share((line << 6) + 8 * w + b);
    end
  endfunction

  // RANDOM TRAFFIC
  function automatic void random_ops(int count, int load_pct = 55, int fence_pct = 3);
    for (int n = 0; n < count; n++) begin
      longint unsigned line_va = lines[urange(0, lines.size()-1)];
      bit shared = shared_lines.exists(pa_of(line_va) >> 6);
      int bytes = 1 << urange(0, 3);
      int offset = chance(60) ? bytes * urange(0, 64 / bytes - 1) : urange(0, 64 - bytes);
      int pick = urange(0, 99);
      if (pick < load_pct) void'(load(line_va + offset, bytes, chance(15) && bytes < 8));
      else if (pick < 100 - fence_pct) begin
        if (shared) offset = 16 * urange(0, 3) + bytes * urange(0, 8 / bytes - 1);
        void'(store(line_va + offset, bytes, {$urandom, $urandom}));
      end else begin
        case (urange(
            0, 5
        ))
          0: void'(fence(4'b0011, 4'b0011));
          1: void'(fence(4'b0001, 4'b0001));
          2: void'(fence(4'b0010, 4'b0011));
          3: void'(fence(4'b0011, 4'b0011, 1));
          4: void'(fence(4'b0000, 4'b0000, 0, 1));
          default: void'(fence(4'b0001, 4'b0010));
        endcase
      end
    end
  endfunction

  // RUN CONTROL
  task automatic wait_idle(string what);
    longint unsigned start = cycle;
    longint unsigned last = u_rob.last_commit_edge;
    // The idle flag is registered, so ops pushed just now are not in it yet.
    repeat (2) @(posedge clk);
    while (!(rob_idle && rst_n)) begin
      @(posedge clk);
      if (u_rob.last_commit_edge != last) begin
        last  = u_rob.last_commit_edge;
        start = cycle;
      end
      if (cycle - start > STALL_CYCLES) begin
        fail($sformatf(
             "no commit for %0d cycles while %s (tail %0d, next op %0d of %0d), head %s",
             STALL_CYCLES,
             what,
             u_rob.tail,
             u_rob.next_seq,
             program_ops.size(),
             u_rob.head_text()
             ));
        finish();
      end
    end
  endtask

  task automatic wait_link_up();
    while (!u_l2.link_up) @(posedge clk);
  endtask

  // Takes every line back from the L1 after a full fence, then compares memory.
  task automatic drain_and_compare();
    longint unsigned start;
    int mismatches = 0;
    longint unsigned addresses[longint unsigned];
    probe_pct = 0;
    void'(fence(4'b0011, 4'b0011));
    wait_idle("draining");
    start = cycle;
    // The miss of a killed load still completes its fill, so a line can arrive after the fence.
    while ((dir.size() > 0 || acquire_open.size() > 0 || u_l2.probe_sent.size() > 0 ||
            probe_queue.size() > 0 || u_l2.probe_waiting.size() > 0) && cycle - start < STALL_CYCLES)
    begin
      foreach (dir[line]) if (!probe_pending(line)) probe_queue.push_back('{line, PRB_TO_I, 0});
      @(posedge clk);
    end
    check(dir.size() == 0, $sformatf("%0d lines still held after probes to I", dir.size()));
    foreach (ref_memory.bytes[pa]) addresses[pa] = 1;
    foreach (l2_mem.bytes[pa]) addresses[pa] = 1;
    foreach (addresses[pa]) begin
      if (ue_lines.exists(pa >> 6) && ue_lines[pa>>6]) continue;
      checks++;
      if (l2_mem.read(pa) != ref_memory.read(pa)) begin
        mismatches++;
        errors++;
        if (mismatches <= 10)
          $error(
              "final memory at %h holds %h, expected %h", pa, l2_mem.read(pa), ref_memory.read(pa)
          );
      end
    end
    $display("final memory: %0d bytes compared, %0d differ", addresses.size(), mismatches);
  endtask

  task automatic finish();
    $display("commits: %0d loads, %0d stores; traps %0d, flushes %0d, ordering replays %0d",
             u_rob.loads_committed, u_rob.stores_committed, u_rob.traps, u_rob.flushes,
             u_rob.ordreps);
    $display("link: %0d grants, %0d probes, %0d releases, %0d injected errors, %0d link resets",
             u_l2.grants, u_l2.probes, u_l2.releases, u_l2.injected, u_l2.link_resets);
    $display("walker: %0d walks, at most %0d outstanding", u_walker.requests,
             u_walker.max_outstanding);
    if (ignore_ordrep) begin
      $display("order check: %0d bytes caught out of order with ordering replays dropped",
               order_catches);
      check(order_catches > 0, "no byte was caught out of order with ordering replays dropped");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED %0d checks", checks);
    else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  endtask

  // Drops rst_ni between clock edges for a few cycles and raises it after a rising edge.
  task automatic pulse_lsu_reset(int length);
    #(1 + $urandom % 8);
    rst_n = 0;
    ref_memory.copy_from(l2_mem);
    repeat (length) @(posedge clk);
    #1 rst_n = 1;
  endtask

  task automatic pulse_apb_reset(int length);
    #(1 + $urandom % 8);
    presetn = 0;
    repeat (length) @(posedge clk);
    #1 presetn = 1;
  endtask

  // TESTS
  // Loads and stores in M-mode without translation, some forwarded and some from memory.
  task automatic test_smoke();
    // verilator no_inline_task
    set_csr(default_csr(PRIV_M, SATP_BARE));
    void'(store(64'h8000_1000, 8, 64'h0123_4567_89ab_cdef));
    void'(load(64'h8000_1000, 8, 0, 20));
    void'(load(64'h8000_1004, 4, 0, 20));
    void'(load(64'h8000_1007, 1, 1, 20));
    void'(load(64'h8000_2000, 8));
    void'(store(64'h8000_2008, 4, 64'hdead_beef));
    void'(load(64'h8000_2008, 2, 0, 30));
    void'(load(64'h8000_3002, 2));
    void'(store(64'h8000_3040, 2, 64'h5a5a));
    void'(load(64'h8000_3040, 8));
    void'(load(IO_PA + 'h10, 4));
    void'(store(IO_PA + 'h18, 8, 64'h1122_3344_5566_7788));
    void'(load(IO_PA + 'h18, 8));
    wait_idle("running");
    drain_and_compare();
  endtask

  // Full cover, partial overlap, missing data, and CSB bytes under SQ bytes.
  task automatic test_forward();
    // verilator no_inline_task
    longint unsigned base;
    map_sv39();
    for (int round = 0; round < 8; round++) begin
      base = DATA_VA + round * 4096 + 64 * urange(0, 60);
      void'(store(base, 8, {$urandom, $urandom}));
      void'(load(base, 8, 0, 10));
      void'(load(base + 2, 2, 1, 10));
      void'(load(base + 5, 1, 0, 10));
      void'(store(base + 16, 4, {$urandom, $urandom}));
      void'(load(base + 14, 4, 0, 8));  // partial overlap
      void'(load(base + 16, 8, 0, 8));  // store covers half
      void'(store(base + 24, 8, {$urandom, $urandom}, 60));  // data arrives late
      void'(load(base + 24, 4, 0, 2));
      void'(load(base + 28, 4, 0, 2));
      void'(store(base + 32, 8, {$urandom, $urandom}));  // commits into the CSB
      void'(store(base + 34, 2, {$urandom, $urandom}, 80));  // waits in the SQ
      void'(load(base + 32, 8, 0, 100));
      void'(load(base + 34, 2, 0, 100));
      void'(store(base + 40, 4, {$urandom, $urandom}));
      void'(store(base + 40, 4, {$urandom, $urandom}, 70));
      void'(load(base + 40, 4, 0, 110));
      void'(load(base + 40, 8, 0, 110));
    end
    wait_idle("running");
    drain_and_compare();
  endtask

  // Each fence kind behind two stores that commit in the fence's cycle, fences without stores,
  // and store-buffering litmus rounds against another hart.
  task automatic test_fence();
    // verilator no_inline_task
    bit [3:0] preds[7] = '{4'b0011, 4'b0001, 4'b0010, 4'b0011, 4'b0000, 4'b0001, 4'b0010};
    bit [3:0] succs[7] = '{4'b0011, 4'b0001, 4'b0010, 4'b0011, 4'b0000, 4'b0010, 4'b0001};
    bit tsos[7] = '{0, 0, 0, 1, 0, 0, 0};
    bit fence_is[7] = '{0, 0, 0, 0, 1, 0, 0};
    map_sv39();
    share_lines(8);
    commit_width_pct = 100;
    for (int k = 0; k < 7; k++) begin
      void'(fence(preds[k], succs[k], tsos[k], fence_is[k]));
      void'(load(lines[k], 8));
    end
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 7; k++) begin
        longint unsigned a = lines[(k*5+round)%lines.size()];
        longint unsigned b = lines[(k*5+round+1)%lines.size()];
        void'(store(a, 8, {$urandom, $urandom}, 1, 0));
        void'(store(b + 16, 8, {$urandom, $urandom}, 1, 0));
        void'(fence(preds[k], succs[k], tsos[k], fence_is[k]));
        void'(load(b + 8, 8, 0, 1));
        void'(load(a, 8, 0, 1));
      end
    end
    wait_idle("running fences");
    litmus_store_buffering(12);
    drain_and_compare();
  endtask

  function automatic bit probe_pending(longint unsigned line);
    foreach (probe_queue[i]) if (probe_queue[i].line == line) return 1;
    foreach (u_l2.probe_waiting[i]) if (u_l2.probe_waiting[i].line == line) return 1;
    return u_l2.probe_sent.exists(line);
  endfunction

  // Another hart's access: the L2 model probes this L1 and waits for the answer.
  task automatic probe_line(longint unsigned line, lcr_prb_op_e op);
    probe_queue.push_back('{line, op, 0});
    @(posedge clk);
    while (probe_pending(line)) @(posedge clk);
  endtask

  // This hart runs sd x; fence rw,rw; ld y while another hart writes y and then reads x.
  // Both reads returning the old values is forbidden.
  task automatic litmus_store_buffering(int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint unsigned x_va = lines[(2*round)%lines.size()];
      longint unsigned y_va = lines[(2*round+9)%lines.size()] + 8;
      longint unsigned x_pa = pa_of(x_va);
      longint unsigned y_pa = pa_of(y_va);
      byte unsigned y_old;
      byte unsigned x_old;
      byte unsigned x_seen;
      ref_op y_load;
      int start;
      shared_lines[y_pa>>6] = 1;
      for (int b = 0; b < 8; b++) model.share(y_pa + b);
      void'(load(y_va, 8));  // bring y into the L1
      wait_idle("litmus warm-up");
      x_old = ref_memory.read(x_pa);
      y_old = ref_memory.read(y_pa);
      void'(store(x_va, 8, 64'(x_old) ^ 64'hff, 1, 0));
      void'(store(x_va + 16, 8, 64'h1, 1, 0));
      void'(fence(4'b0011, 4'b0011));
      y_load = load(y_va, 1, 1, 1);
      start  = urange(0, 60);
      fork
        begin
          repeat (start) @(posedge clk);
          probe_line(y_pa >> 6, PRB_TO_I);
          model.other_write(y_pa, y_old ^ 8'h5a);
          l2_mem.write(y_pa, y_old ^ 8'h5a);
          probe_line(x_pa >> 6, PRB_TO_S);
          x_seen = l2_mem.read(x_pa);
        end
        wait_idle("litmus");
      join
      check(u_rob.load_values.exists(y_load.seq), "litmus load of y did not commit");
      check(!(x_seen == x_old && u_rob.load_values[y_load.seq][7:0] == y_old), $sformatf(
            "store buffering round %0d: both harts read the old values", round));
    end
  endtask

  // Trap and mispredict flushes while committed stores wait in the SQ behind a full CSB,
  // before and after the ROB index wraps.
  task automatic test_flush_committed();
    // verilator no_inline_task
    map_sv39();
    grant_latency = 300;
    commit_width_pct = 100;
    for (int round = 0; round < 6; round++) begin
      for (int s = 0; s < 22; s++)
      void'(store(lines[(round*7+s)%lines.size()] + 8 * (s % 8), 8, {$urandom, $urandom}, 1, 0));
      void'(load(FAULT_VA + 64 * round, 8, 0, 1, 0));  // page fault
      for (int s = 0; s < 4; s++)
      void'(store(lines[(round+s)%lines.size()] + 1, 1, $urandom, 1, 0));
      void'(load(lines[round], 8, 0, 200, 0));
      void'(store(lines[round+1] + 2, 2, $urandom, 1, 40));
    end
    flush_real_pct = 2;
    wait_idle("running");
    flush_real_pct = 0;
    drain_and_compare();
  endtask

  // SFENCE.VMA with four walks in flight, a PTE store ahead of the fence, and both 1 GiB
  // pieces of one Sv48 512 GiB leaf removed by an address fence at one of them.
  task automatic test_sfence();
    // verilator no_inline_task
    longint unsigned pte_addr = PTE_PA + 8 * 5;
    longint unsigned target_va = DATA_VA + 'h8000;
    longint unsigned new_pa = DATA_PA + 'h3_0000;
    longint unsigned huge_va = 64'h0080_0000_0000;  // VPN[3] = 1
    longint unsigned piece_a = huge_va + 64'h8000_0000;
    longint unsigned piece_b = huge_va + 64'h10_0000_0000;
    longint unsigned huge_pte_addr = PTE_PA + 8 * 9;
    map_sv39();
    walk_latency_max = 160;

    // Walks in flight across SFENCE.VMA
    void'(store(lines[0], 8, {$urandom, $urandom}, 80));
    void'(sfence_vma(1, 1, 0, 0));
    for (int p = 0; p < 6; p++) void'(load(DATA_VA + p * 4096 + 8 * p, 8, 0, 1, 0));
    wait_idle("walks across SFENCE.VMA");

    // PTE store, SFENCE.VMA, then a load through the new PTE
    pages.map(target_va, 0, DATA_PA + 'h8000, RWAD, pte_addr);
    for (int b = 0; b < 8; b++) begin
      l2_mem.write(pte_addr + b, 8'(pages.leaves[pages.key(0, target_va[47:12])].pte >> (8 * b)));
      ref_memory.write(pte_addr + b, l2_mem.read(pte_addr + b));
    end
    void'(load(target_va + 16, 8));
    wait_idle("old mapping");
    void'(store(PTE_VA + 8 * 5, 8, ((new_pa >> 12) << PTE_PPN_LO) | RWAD));
    void'(sfence_vma(0, 1, target_va, 0));
    void'(load(target_va + 16, 8, 0, 1, 0));
    void'(load(target_va + 24, 8, 0, 1, 0));
    wait_idle("new mapping");

    // 512 GiB leaf in Sv48: take both pieces, remove the A bit, fence piece A only
    set_csr(default_csr(PRIV_S, SATP_SV48));
    void'(sfence_vma(1, 1, 0, 0));
    pages.map(huge_va, 3, 64'h0, RWAD, huge_pte_addr);
    for (int b = 0; b < 8; b++) begin
      l2_mem.write(huge_pte_addr + b, 8'(RWAD >> (8 * b)));
      ref_memory.write(huge_pte_addr + b, l2_mem.read(huge_pte_addr + b));
    end
    void'(load(piece_a, 8));
    void'(load(piece_b, 8));
    wait_idle("512 GiB leaf");
    void'(store(PTE_VA + 8 * 9, 8, 64'(RWAD & ~(8'd1 << PTE_A))));
    void'(sfence_vma(0, 1, piece_a, 0));
    void'(load(piece_a + 8, 8, 0, 1, 0));
    void'(load(piece_b + 8, 8, 0, 1, 0));
    wait_idle("512 GiB leaf fenced");
    drain_and_compare();
  endtask

  // Page, access and misaligned faults, poison on writeback, faults only at the head and
  // faulting ops that are flushed.
  task automatic test_faults();
    // verilator no_inline_task
    lcr_csr_t value;
    map_sv39();
    mispredict_pct = 15;
    for (int round = 0; round < 3; round++) begin
      void'(load(FAULT_VA + 8, 8));  // not mapped
      void'(store(FAULT_VA + 'h1010, 4, 1));  // read-only page
      void'(load(FAULT_VA + 'h2000, 8));  // user page in S-mode
      void'(load(FAULT_VA + 'h3000, 8));  // A clear
      void'(store(FAULT_VA + 'h4000, 8, 2));  // D clear
      void'(load(FAULT_VA + 'h5000, 4));  // walker access fault
      void'(load(FAULT_VA + 'h6000, 8));  // no PMA region
      void'(store(FAULT_VA + 'h7000, 2, 3));  // PMP denies
      void'(load(FAULT_VA + 'h20_0000, 8));  // misaligned superpage
      void'(load(FAULT_VA + 'h8000, 8));  // walker page fault
      void'(load(64'h0000_8000_0000_0000, 8));  // not canonical
      void'(load(IO_VA + 3, 4));  // misaligned device access
      void'(load(DATA_VA + 60, 8));  // crosses a line, split
      void'(store(DATA_VA + 'h1ffe, 4, 4));  // crosses a page, split
      // A faulting load and younger ops on its poisoned result
      void'(load(FAULT_VA + 16, 8, 0, 1));
      begin
        ref_op op = load(FAULT_VA + 64, 8, 0, 4);
        op.base_poison = 1;
        op = load(FAULT_VA + 'h3040, 4, 0, 6);
        op.base_poison = 1;
      end
      // The faulting load waits behind an older one that is slow to issue
      void'(load(FAULT_VA + 'h3008, 8, 0, 150));
      void'(load(FAULT_VA + 24, 8, 0, 1));
    end
    wait_idle("running faults");

    // The same pages in M-mode translate nothing and only PMA and PMP apply
    value = model.csr;
    value.priv = PRIV_M;
    set_csr(value);
    void'(load(64'h0000_0000_0000_0040, 8));  // no PMA region
    void'(load(IO_PA + 6, 4));  // misaligned device access
    wait_idle("running M-mode faults");
    value.pmpcfg[0] = 8'h98;  // locked, no access
    set_csr(value);
    void'(store(PMP_PA + 16, 8, 5));
    wait_idle("running M-mode faults");
    mispredict_pct = 0;
    drain_and_compare();
  endtask

  // Random mixed traffic with flushes, backpressure, probes and reordered fills.
  task automatic test_random(int count);
    // verilator no_inline_task
    map_sv39();
    share_lines(6);
    mispredict_pct = 8;
    flush_real_pct = 1;
    probe_pct = 3;
    grant_jitter = 16;
    fill_error_pct = 3;
    random_ops(count);
    wait_idle("running random traffic");
    mispredict_pct = 0;
    flush_real_pct = 0;
    drain_and_compare();
  endtask

  // An LSU reset in mid-traffic, then an APB reset in mid-traffic, each alone.
  task automatic test_reset();
    // verilator no_inline_task
    map_sv39();
    probe_pct = 4;
    mispredict_pct = 5;
    for (int round = 0; round < 3; round++) begin
      random_ops(300);
      // Wait for a grant, a probe or a release in flight
      for (int n = 0; n < 2000; n++) begin
        @(posedge clk);
        if (u_l2.response_active && u_l2.probe_sent.size() > 0) break;
        if (n > 200 && (u_l2.response_active || u_l2.probe_sent.size() > 0 ||
                        u_l2.rack_due.size() > 0))
          break;
      end
      probe_pct = 0;
      pulse_lsu_reset(urange(2, 12));
      probe_pct = 4;
      if (round == 1) begin
        // A miss in the first cycle after the link-reset acknowledge
        wait_link_up();
        void'(load(lines[urange(0, lines.size()-1)], 8, 0, 0, 0));
      end else begin
        // An access in the first cycle after reset
        void'(load(lines[urange(0, lines.size()-1)], 8, 0, 0, 0));
      end
      random_ops(200);
      wait_idle("after the LSU reset");
    end

    random_ops(600);
    repeat (300) @(posedge clk);
    pulse_apb_reset(urange(3, 20));
    repeat (100) @(posedge clk);
    pulse_apb_reset(1);
    wait_idle("after the APB reset");
    mispredict_pct = 0;
    drain_and_compare();
  endtask

  // Register reads of the error log right after each reset.
  task automatic test_reset_apb();
    // verilator no_inline_task
    map_sv39();
    u_apb.read_expect(12'h000, 32'h4c43_5201, 0);
    pulse_apb_reset(5);
    u_apb.read_expect(12'h000, 32'h4c43_5201, 0);
    random_ops(200);
    repeat (100) @(posedge clk);
    pulse_lsu_reset(6);
    u_apb.read_expect(12'h000, 32'h4c43_5201, 0);
    u_apb.read_expect(12'h004, 32'h1, 0);
    wait_idle("running");
    drain_and_compare();
  endtask

  // 20,000 cycles of random hits without aliasing after a warm-up that brings the lines in.
  task automatic test_throughput();
    // verilator no_inline_task
    localparam int WINDOW = 20_000;
    longint unsigned loads_before;
    longint unsigned stores_before;
    longint unsigned cancels_before;
    real loads_per_cycle;
    real stores_per_cycle;
    real cancels_per_load;
    map_sv39();
    issue_gap_pct = 0;
    issue_delay_max = 2;
    gap_max = 0;
    disp_slot_pct = 100;
    commit_width_pct = 100;
    for (int line = 0; line < 256; line++) void'(load(DATA_VA + 64 * line, 8, 0, 0, 0));
    wait_idle("warming up");
    for (int n = 0; n < 90_000; n++) begin
      int bytes = 1 << urange(0, 3);
      if (n % 3 != 2)
        void'(load(
            DATA_VA + 64 * urange(0, 127) + bytes * urange(0, 64 / bytes - 1), bytes, 0, 0, 0
        ));
      else
        void'(store(
            DATA_VA + 64 * urange(
                128, 255
            ) + bytes * urange(
                0, 64 / bytes - 1
            ),
            bytes,
            {
              $urandom, $urandom
            },
            0,
            0
        ));
    end
    repeat (200) @(posedge clk);
    loads_before   = u_rob.loads_committed;
    stores_before  = u_rob.stores_committed;
    cancels_before = u_rob.cancels;
    start_slot_count();
    repeat (WINDOW) @(posedge clk);
    loads_per_cycle = real'(u_rob.loads_committed - loads_before) / WINDOW;
    stores_per_cycle = real'(u_rob.stores_committed - stores_before) / WINDOW;
    cancels_per_load = real'(u_rob.cancels - cancels_before) /
        real'((u_rob.loads_committed - loads_before) + 1);
    report_load_slots();
    stop_dispatch = 1;
    $display("PERF loads_per_cycle %0.3f target 1.8 %s", loads_per_cycle,
             loads_per_cycle >= 1.8 ? "met" : "missed");
    $display("PERF stores_per_cycle %0.3f target 0.9 %s", stores_per_cycle,
             stores_per_cycle >= 0.9 ? "met" : "missed");
    $display("PERF cancels_per_load %0.3f", cancels_per_load);
    check(loads_per_cycle >= 1.8, $sformatf("%0.3f loads a cycle, target 1.8", loads_per_cycle));
    check(stores_per_cycle >= 0.9, $sformatf("%0.3f stores a cycle, target 0.9", stores_per_cycle));
    wait_idle("stopping");
    drain_and_compare();
  endtask

  `include "tb_lsu_miss.svh"
  `include "tb_lsu_errlog.svh"
  `include "tb_lsu_amo.svh"
  `include "tb_lsu_vec.svh"
  `include "tb_lsu_order.svh"
  `include "tb_lsu_perf.svh"
  `include "tb_lsu_ecc.svh"
  `include "tb_lsu_review.svh"
  `include "tb_lsu_spike.svh"
  `include "tb_lsu_vgroup.svh"
  `include "tb_lsu_vorder.svh"
  `include "tb_lsu_dir.svh"
  `include "tb_lsu_vstore.svh"
  `include "tb_lsu_meet.svh"
  `include "tb_lsu_timing.svh"
  `include "tb_lsu_held.svh"
  `include "tb_lsu_repair.svh"
  `include "tb_lsu_vcsb.svh"
  `include "tb_lsu_head.svh"
  `include "tb_lsu_reset.svh"
  `include "tb_lsu_behind.svh"

  // MAIN
  initial begin
    int seed;
    string name;
    // Both resets fall after time 0, so the asynchronous resets see an edge from any start state.
    rst_n   = 1;
    presetn = 1;
    #1 rst_n = 0;
    presetn = 0;
    csr = '0;
    new_memory();
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test_name = name;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400_000;
    random_init = $test$plusargs("random_init");
    if ($test$plusargs("load_hold")) hold_loads_for_stores = 1;
    if ($test$plusargs("no_drain_check")) check_drain = 0;
    if ($test$plusargs("ignore_ordrep")) ignore_ordrep = 1;
    if ($value$plusargs("grant_latency=%d", seed)) grant_latency = seed;
    if ($value$plusargs("fill_errors=%d", seed)) fill_error_forced = seed;
    $display("test %s, loads wait for older overlapping store addresses: %s", name,
             hold_loads_for_stores ? "on" : "off");
    repeat (5) @(posedge clk);
    #1 presetn = 1;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    case (name)
      "smoke": test_smoke();
      "forward": test_forward();
      "fence": test_fence();
      "flush_committed": test_flush_committed();
      "sfence": test_sfence();
      "faults": test_faults();
      "reset": test_reset();
      "reset_apb": test_reset_apb();
      "random": test_random(3000);
      "throughput": test_throughput();
      "coh_cases": test_coh_cases();
      "drain_probe": test_drain_probe();
      "probe_on_grant": test_probe_on_grant();
      "link_reset": test_link_reset();
      "refill": test_refill();
      "litmus": test_litmus();
      "errlog": test_errlog();
      "load_event_flush": test_load_event_flush();
      "amo_alu": test_amo_alu();
      "amo_lrsc": test_amo_lrsc();
      "amo_faults": test_amo_faults();
      "amo_order": test_amo_order();
      "amo_interrupt": test_amo_interrupt();
      "amo_counter": test_amo_counter();
      "amo_spinlock": test_amo_spinlock();
      "amo_sc_ordrep": test_amo_sc_ordrep();
      "amo_random": test_amo_random();
      "amo_fault_head_flush": test_amo_fault_head_flush();
      "vec_unit": test_vec_unit();
      "vec_strided": test_vec_strided();
      "vec_indexed": test_vec_indexed();
      "vec_segment": test_vec_segment();
      "vec_whole_mask": test_vec_whole_mask();
      "vec_ff": test_vec_ff();
      "vec_faults": test_vec_faults();
      "vec_corner": test_vec_corner();
      "vec_random": test_vec_random();
      "vec_throughput": test_vec_throughput();
      "vec_elem_rate": test_vec_elem_rate();
      "vec_partial_throughput": test_vec_partial_throughput();
      "order_random": test_order_random(3000);
      "late_order": test_late_order(2);
      "load_load": test_load_load(400);
      "ll_probe": test_ll_probe(48);
      "replay_bank": test_replay("bank");
      "replay_mshr": test_replay("mshr");
      "replay_tlb": test_replay("tlb");
      "replay_store": test_replay("store");
      "split": test_split();
      "split_corner": test_split_corner(6);
      "flush_fill": test_flush_fill(48);
      "store_poison": test_store_poison(12);
      "io_store": test_io_store(8);
      "io_store_younger_flush": test_io_store_younger_flush();
      "io_store_head_flush": test_io_store_head_flush(36);
      "ecc": test_ecc();
      "lr_load_order": test_lr_load_order(16);
      "ecc_mark": test_ecc_mark(40);
      "lost_probe": test_lost_probe();
      "vec_store_start": test_vec_store_start(24);
      "vec_flush_retry": test_vec_flush_retry(48);
      "vec_epoch": test_vec_epoch(64);
      "drain_ecc": test_drain_ecc(32);
      "lost_mark": test_lost_mark(12);
      "vec_lr": test_vec_lr(8);
      "vec_group": test_vec_group();
      "vec_split_low_half": test_vec_split_low_half(16);
      "vec_event_flush": test_vec_event_flush();
      "vec_store_order": test_vec_store_order(24);
      "vec_load_pass": test_vec_load_pass(24);
      "sfence_walks": test_sfence_walks(4);
      "apb_reset_traffic": test_apb_reset_traffic(4);
      "drain_l3_ce": test_drain_l3_ce(80);
      "hold_subbank": test_hold_subbank(24);
      "hold_lost_way": test_hold_lost_way(8);
      "vec_mask_flush": test_vec_mask_flush(8);
      "vec_mask_ecc": test_vec_mask_ecc(16);
      "vec_store_throughput": test_vec_store_throughput();
      "vec_store_group": test_vec_store_group();
      "vec_store_backpressure": test_vec_store_backpressure();
      "grant_flush": test_grant_flush(200);
      "split_csb_full": test_split_csb_full(8);
      "lr_hold_handoff": test_lr_hold_handoff(64);
      "vec_pmp_word": test_vec_pmp_word(12);
      "vec_fallback_reads": test_vec_fallback_reads(16);
      "drain_refused": test_drain_refused(16);
      "load_to_use": test_load_to_use();
      "r10_2": test_r10_2(12);
      "r10_3": test_r10_3(12);
      "r10_4": test_r10_4(12);
      "probe_flushed_hold": test_probe_flushed_hold(6);
      "fill_tag_repair": test_fill_tag_repair(8);
      "vec_store_full_csb": test_vec_store_full_csb(8);
      "vec_store_over_scalar": test_vec_store_over_scalar(12);
      "vec_store_refused": test_vec_store_refused(6);
      "vec_store_refused_flush": test_vec_store_refused_flush(8);
      "vec_store_refused_fault": test_vec_store_refused_fault(8);
      "probe_forwarded_waiter": test_probe_forwarded_waiter(16);
      "probe_repair_bound": test_probe_repair_bound(8);
      "store_load_late": test_store_load_late(96);
      "ecc_same_pipe": test_ecc_same_pipe(16);
      "ecc_busy_after_probe": test_ecc_busy_after_probe();
      "ecc_killed_replay": test_ecc_killed_replay(96);
      "fence_done": test_fence_done(2);
      "head_commit": test_head_commit(2);
      "reset_walk": test_reset_walk(16);
      "reset_vrf": test_reset_vrf(16);
      "flush_behind_grant": test_flush_behind_grant(400);
      "vec_flush_behind_grant": test_vec_flush_behind_grant(8);
      "errlog_back_to_back": test_errlog_back_to_back();
      "store_faults": test_store_faults();
      "vec_vrf_port": test_vec_vrf_port();
      "spike": test_spike();
      default: fail($sformatf("unknown test %s", name));
    endcase
    finish();
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog expired after %0d cycles", max_cycles));
      finish();
    end
  end

  // Tests with processes of their own, included last so that the processes above keep their random seeds
  `include "tb_lsu_apb.svh"
  `include "tb_lsu_stfault.svh"
  `include "tb_lsu_vport.svh"

endmodule
