// Resets of the synthesized netlist from an unknown start state.
module tb_lsu_reset_x;
  import lcr_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 300;
  localparam int unsigned LINK_REQ_LIMIT = 16;  // edges from the rst_ni release to link_reset_req_o
  localparam int unsigned LINK_ACK_DELAY = 5;
  localparam int unsigned PRINTED_ERRORS = 40;
  localparam int unsigned LSU_CONTROLS = 4 * LD_PIPES + 21;
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = 'h000;
  localparam logic [APB_ADDR_W-1:0] CTRL_ADDR = 'h004;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4c43_5201;

  logic                               clk;
  logic                               rst_n;
  logic                               presetn;
  int unsigned                        checks;
  int unsigned                        errors;
  longint unsigned                    cycle;
  bit                                 armed;
  bit                                 apb_first;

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
  lcr_csr_t                           csr;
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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  // DUT
  lcr_lsu u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .disp_i             (disp),
      .disp_ready_o       (disp_ready),
      .disp_lq_idx_o      (disp_lq_idx),
      .disp_sq_idx_o      (disp_sq_idx),
      .lq_free_o          (lq_free),
      .sq_free_o          (sq_free),
      .ld_issue_valid_i   (ld_issue_valid),
      .ld_issue_ready_o   (ld_issue_ready),
      .ld_issue_i         (ld_issue),
      .sta_issue_valid_i  (sta_issue_valid),
      .sta_issue_ready_o  (sta_issue_ready),
      .sta_issue_i        (sta_issue),
      .std_issue_valid_i  (std_issue_valid),
      .std_issue_ready_o  (std_issue_ready),
      .std_issue_i        (std_issue),
      .vop_issue_valid_i  (vop_issue_valid),
      .vop_issue_ready_o  (vop_issue_ready),
      .vop_issue_i        (vop_issue),
      .ld_wakeup_valid_o  (ld_wakeup_valid),
      .ld_wakeup_rob_idx_o(ld_wakeup_rob_idx),
      .ld_cancel_valid_o  (ld_cancel_valid),
      .ld_cancel_rob_idx_o(ld_cancel_rob_idx),
      .ld_wb_valid_o      (ld_wb_valid),
      .ld_wb_o            (ld_wb),
      .st_done_valid_o    (st_done_valid),
      .st_done_o          (st_done),
      .op_done_valid_o    (op_done_valid),
      .op_done_o          (op_done),
      .rob_head_i         (rob_head),
      .commit_lq_cnt_i    (commit_lq_cnt),
      .commit_sq_cnt_i    (commit_sq_cnt),
      .head_fault_valid_o (head_fault_valid),
      .head_fault_o       (head_fault),
      .nonspec_req_o      (nonspec_req),
      .nonspec_rob_idx_o  (nonspec_rob_idx),
      .nonspec_gnt_i      (nonspec_gnt),
      .flush_valid_i      (flush_valid),
      .flush_rob_idx_i    (flush_rob_idx),
      .ordrep_valid_o     (ordrep_valid),
      .ordrep_rob_idx_o   (ordrep_rob_idx),
      .csr_i              (csr),
      .sfence_valid_i     (sfence_valid),
      .sfence_i           (sfence),
      .sfence_done_o      (sfence_done),
      .walk_req_valid_o   (walk_req_valid),
      .walk_req_ready_i   (walk_req_ready),
      .walk_req_o         (walk_req),
      .walk_rsp_valid_i   (walk_rsp_valid),
      .walk_rsp_i         (walk_rsp),
      .vrf_rd_valid_o     (vrf_rd_valid),
      .vrf_rd_ready_i     (vrf_rd_ready),
      .vrf_rd_o           (vrf_rd),
      .vrf_rd_rsp_valid_i (vrf_rd_rsp_valid),
      .vrf_rd_rsp_data_i  (vrf_rd_rsp_data),
      .vrf_wr_valid_o     (vrf_wr_valid),
      .vrf_wr_o           (vrf_wr),
      .acq_valid_o        (acq_valid),
      .acq_ready_i        (acq_ready),
      .acq_o              (acq),
      .gnt_valid_i        (gnt_valid),
      .gnt_ready_o        (gnt_ready),
      .gnt_i              (gnt),
      .gack_valid_o       (gack_valid),
      .gack_ready_i       (gack_ready),
      .gack_o             (gack),
      .prb_valid_i        (prb_valid),
      .prb_ready_o        (prb_ready),
      .prb_i              (prb),
      .pack_valid_o       (pack_valid),
      .pack_ready_i       (pack_ready),
      .pack_o             (pack),
      .rel_valid_o        (rel_valid),
      .rel_ready_i        (rel_ready),
      .rel_o              (rel),
      .rack_valid_i       (rack_valid),
      .rack_ready_o       (rack_ready),
      .rack_i             (rack),
      .link_reset_req_o   (link_reset_req),
      .link_reset_ack_i   (link_reset_ack),
      .presetn_i          (presetn),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .err_irq_o          (err_irq)
  );

  // CONTROL OUTPUTS
  wire [LSU_CONTROLS-1:0] lsu_controls = {
    disp_ready,
    ld_issue_ready,
    sta_issue_ready,
    std_issue_ready,
    vop_issue_ready,
    ld_wakeup_valid,
    ld_cancel_valid,
    ld_wb_valid,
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
    rack_ready
  };
  wire [3:0] other_controls = {link_reset_req, pready, pslverr, err_irq};

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= PRINTED_ERRORS) $error("[cycle %0d] %s", cycle, what);
    end
  endfunction

  // Outputs settle after the rising edge, so they are sampled on the falling one. The check is armed by
  // the first assertion of both resets and then holds in every cycle, in reset and out of it.
  always @(negedge clk) begin
    if (armed) begin
      check(!$isunknown({lsu_controls, other_controls}), $sformatf(
            "control output unknown: LSU valids and readies %b, link_reset_req, pready, pslverr, err_irq %b",
            lsu_controls,
            other_controls
            ));
      if (!rst_n) check(lsu_controls == '0, "LSU valid or ready high in rst_ni reset");
      if (!presetn) check(!pready && !err_irq, "pready_o or err_irq_o high in presetn_i reset");
    end
  end

  // IDLE NEIGHBOURS
  // Every payload is unknown while its valid is low, so no control output can lean on one.
  task automatic idle_inputs();
    disp = 'x;
    for (int slot = 0; slot < DISPATCH_W; slot++) disp[slot].valid = 1'b0;
    ld_issue_valid = '0;
    ld_issue = 'x;
    sta_issue_valid = 1'b0;
    sta_issue = 'x;
    std_issue_valid = 1'b0;
    std_issue = 'x;
    vop_issue_valid = 1'b0;
    vop_issue = 'x;
    rob_head = '0;
    commit_lq_cnt = '0;
    commit_sq_cnt = '0;
    nonspec_gnt = 1'b0;
    flush_valid = 1'b0;
    flush_rob_idx = 'x;
    csr = '0;
    sfence_valid = 1'b0;
    sfence = 'x;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = 'x;
    vrf_rd_ready = 1'b0;
    vrf_rd_rsp_valid = 1'b0;
    vrf_rd_rsp_data = 'x;
    acq_ready = 1'b0;
    gnt_valid = 1'b0;
    gnt = 'x;
    gack_ready = 1'b0;
    prb_valid = 1'b0;
    prb = 'x;
    pack_ready = 1'b0;
    rel_ready = 1'b0;
    rack_valid = 1'b0;
    rack = 'x;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  endtask

  // LINK RESET
  // The L2 side acknowledges a few cycles after the request and holds the acknowledge until it drops.
  int unsigned link_req_cycles;

  always @(posedge clk) begin
    if (!link_reset_req) begin
      link_req_cycles <= 0;
      link_reset_ack  <= 1'b0;
    end else begin
      link_req_cycles <= link_req_cycles + 1;
      link_reset_ack  <= link_req_cycles + 1 >= LINK_ACK_DELAY;
    end
  end

  task automatic lsu_release();
    int unsigned edges = 0;
    #1 rst_n = 1'b1;
    while (link_reset_req !== 1'b1 && edges <= LINK_REQ_LIMIT) begin
      @(negedge clk);
      edges++;
    end
    check(link_reset_req === 1'b1, $sformatf(
          "link_reset_req_o not raised within %0d cycles of the rst_ni release", LINK_REQ_LIMIT));
    edges = 0;
    while (link_reset_req === 1'b1 && edges <= 4 * LINK_ACK_DELAY) begin
      @(negedge clk);
      edges++;
    end
    check(link_reset_req === 1'b0, "link_reset_req_o not dropped after the acknowledge");
  endtask

  // APB
  task automatic apb_read(logic [APB_ADDR_W-1:0] address, bit privileged, bit expect_error,
                          logic [APB_DATA_W-1:0] expected);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    pstrb = '0;
    pprot = {2'b00, privileged};
    @(posedge clk);
    #1 penable = 1'b1;
    @(negedge clk);
    check(pready === 1'b1, "pready_o low in an access phase");
    check(pslverr === expect_error, $sformatf("read of %h: pslverr_o %b", address, pslverr));
    if (!expect_error) check(prdata === expected, $sformatf("read of %h: %h", address, prdata));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 'x;
    pprot = 'x;
    pstrb = 'x;
  endtask

  task automatic apb_reads();
    apb_read(ID_ADDR, 1'b1, 1'b0, ID_VALUE);
    apb_read(CTRL_ADDR, 1'b1, 1'b0, 32'h1);
    apb_read(ID_ADDR, 1'b0, 1'b1, 'x);
  endtask

  // MAIN
  initial begin
    apb_first = $test$plusargs("apb_first");
    idle_inputs();

    // Both resets fall after time 0, so the asynchronous resets see an edge from the unknown start. A
    // simulator that started the flops at zero would leave nothing for the check to find.
    rst_n   = 1'b1;
    presetn = 1'b1;
    #1;
    check($isunknown({lsu_controls, other_controls}), "control outputs known before any reset");
    rst_n   = 1'b0;
    presetn = 1'b0;
    armed   = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);

    // FIRST RELEASE, ONE RESET AT A TIME
    if (apb_first) begin
      #1 presetn = 1'b1;
      apb_reads();
      repeat (RESET_CYCLES) @(posedge clk);
      lsu_release();
    end else begin
      lsu_release();
      repeat (RESET_CYCLES) @(posedge clk);
      #1 presetn = 1'b1;
      apb_reads();
    end
    repeat (IDLE_CYCLES) @(posedge clk);

    // APB RESET ALONE
    #1 presetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 presetn = 1'b1;
    apb_reads();
    repeat (IDLE_CYCLES) @(posedge clk);

    // LSU RESET ALONE
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    lsu_release();
    apb_reads();
    repeat (IDLE_CYCLES) @(posedge clk);

    $display("reset order: %s first, %0d cycles", apb_first ? "presetn_i" : "rst_ni", cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED %0d checks", checks);
    else $display("TEST FAILED %0d of %0d checks", errors, checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    #100_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
