// Unit testbench of the error log and its APB port.
module tb_lcr_errlog;
  import lcr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam logic [31:0] ID_VALUE = 32'h4C43_5201;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] A_CE_COUNT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] A_UE_COUNT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_CE_INFO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] A_CE_ADDR_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] A_CE_ADDR_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] A_UE_INFO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] A_UE_ADDR_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] A_UE_ADDR_HI = 12'h028;

  localparam int unsigned ST_CE = 0;
  localparam int unsigned ST_UE = 1;
  localparam int unsigned ST_IRQ = 2;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic rst_n;
  logic presetn;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic err_irq;
  lcr_err_event_t [ERR_PORTS-1:0] events;

  lcr_errlog dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .err_irq_o(err_irq),
      .event_i(events)
  );

  // REFERENCE MODEL
  typedef struct packed {
    logic [7:0] syndrome;
    logic [3:0] source;
    pa_t        paddr;
  } record_t;

  typedef struct {
    lcr_err_event_t [ERR_PORTS-1:0] events;
    longint unsigned                edge_number;
  } staged_t;

  logic [31:0] m_ce_count;
  logic [31:0] m_ue_count;
  logic m_irq_en;
  logic [2:0] m_status;
  record_t m_ce_record;
  record_t m_ue_record;
  staged_t m_stage[$];
  logic low_at[longint unsigned];  // rst_ni or presetn_i seen low at an edge
  longint unsigned edge_number;
  int unsigned high_edges;  // edges with presetn_i high since its last fall

  // Response expected in the access phase that follows a setup edge
  logic exp_access;
  logic [31:0] exp_prdata;
  logic exp_pslverr;

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned events_logged;
  int unsigned events_dropped;
  int unsigned cov_multi;
  int unsigned cov_count_write_event;
  int unsigned cov_record_clear_event;
  int unsigned cov_irq_clear_event;
  int unsigned cov_ctrl_write_event;
  int unsigned cov_error_response;
  int unsigned cov_held_record;
  int unsigned cov_rst_pulse;
  int unsigned cov_preset_pulse;

  // Stimulus controls
  int event_percent;
  int ue_percent;
  lcr_err_event_t [ERR_PORTS-1:0] scheduled[longint unsigned];  // events by the edge that samples them
  logic random_events;

  task automatic fail(string what);
    errors++;
    $error("edge %0d: %s", edge_number, what);
  endtask

  function automatic logic mapped(logic [APB_ADDR_W-1:0] addr);
    return addr inside {A_ID, A_CTRL, A_STATUS, A_CE_COUNT, A_UE_COUNT, A_CE_INFO, A_CE_ADDR_LO, A_CE_ADDR_HI,
                        A_UE_INFO, A_UE_ADDR_LO, A_UE_ADDR_HI};
  endfunction

  function automatic logic read_only(logic [APB_ADDR_W-1:0] addr);
    return addr inside {A_ID, A_CE_INFO, A_CE_ADDR_LO, A_CE_ADDR_HI, A_UE_INFO, A_UE_ADDR_LO, A_UE_ADDR_HI};
  endfunction

  function automatic logic access_error(logic [APB_ADDR_W-1:0] addr, logic write, logic [2:0] prot);
    return !prot[0] || !mapped(addr) || (write && read_only(addr));
  endfunction

  function automatic logic [31:0] model_read(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      A_ID: return ID_VALUE;
      A_CTRL: return {31'b0, m_irq_en};
      A_STATUS: return {29'b0, m_status};
      A_CE_COUNT: return m_ce_count;
      A_UE_COUNT: return m_ue_count;
      A_CE_INFO: return {20'b0, m_ce_record.source, m_ce_record.syndrome};
      A_CE_ADDR_LO: return m_ce_record.paddr[31:0];
      A_CE_ADDR_HI: return {8'b0, m_ce_record.paddr[55:32]};
      A_UE_INFO: return {20'b0, m_ue_record.source, m_ue_record.syndrome};
      A_UE_ADDR_LO: return m_ue_record.paddr[31:0];
      A_UE_ADDR_HI: return {8'b0, m_ue_record.paddr[55:32]};
      default: return 32'b0;
    endcase
  endfunction

  function automatic logic [31:0] saturating_add(logic [31:0] count, int unsigned n);
    longint unsigned sum = longint'(count) + longint'(n);
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  task automatic model_reset();
    m_ce_count = '0;
    m_ue_count = '0;
    m_irq_en = 1'b1;
    m_status = '0;
    m_ce_record = '0;
    m_ue_record = '0;
    m_stage.delete();
    exp_access = 1'b0;
    high_edges = 0;
  endtask

  // Pick of the first-error record: lowest source, then lowest port
  function automatic int pick(lcr_err_event_t [ERR_PORTS-1:0] ev, logic uncorrectable);
    int best = -1;
    for (int port = 0; port < ERR_PORTS; port++) begin
      if (ev[port].valid && ev[port].uncorrectable == uncorrectable) begin
        if (best < 0 || ev[port].source < ev[best].source) best = port;
      end
    end
    return best;
  endfunction

  // One rising edge, inputs as driven before it
  task automatic model_edge();
    logic write_count_ce, write_count_ue, write_status, write_ctrl;
    logic [2:0] status_cleared;
    edge_number++;
    low_at[edge_number] = !rst_n || !presetn;
    if (!presetn) begin
      model_reset();
      return;
    end
    high_edges++;

    // Write of an access phase, before the event
    write_count_ce = 1'b0;
    write_count_ue = 1'b0;
    write_status = 1'b0;
    write_ctrl = 1'b0;
    status_cleared = '0;
    if (psel && penable && pwrite && !access_error(paddr, 1'b1, pprot)) begin
      case (paddr)
        A_CTRL:
        if (pstrb[0]) begin
          m_irq_en   = pwdata[0];
          write_ctrl = 1'b1;
        end
        A_STATUS:
        if (pstrb[0]) begin
          status_cleared = m_status & pwdata[2:0];
          m_status = m_status & ~pwdata[2:0];
          write_status = 1'b1;
        end
        A_CE_COUNT: begin
          m_ce_count = '0;
          write_count_ce = 1'b1;
        end
        A_UE_COUNT: begin
          m_ue_count = '0;
          write_count_ue = 1'b1;
        end
        default: ;
      endcase
    end

    // Events sampled three edges ago
    if (m_stage.size() > 0 && m_stage[0].edge_number + 3 == edge_number) begin
      staged_t st = m_stage.pop_front();
      longint unsigned n = st.edge_number;
      logic dropped = low_at[n-1] || low_at[n] || low_at[n+1];
      int ce_n = 0;
      int ue_n = 0;
      foreach (st.events[port]) begin
        if (st.events[port].valid) begin
          if (st.events[port].uncorrectable) ue_n++;
          else ce_n++;
        end
      end
      if (dropped) events_dropped += ce_n + ue_n;
      else begin
        int ce_pick = pick(st.events, 1'b0);
        int ue_pick = pick(st.events, 1'b1);
        events_logged += ce_n + ue_n;
        if (ce_n + ue_n > 1) cov_multi++;
        if (write_count_ce && ce_n > 0) cov_count_write_event++;
        if (write_count_ue && ue_n > 0) cov_count_write_event++;
        if (status_cleared[ST_CE] && ce_n > 0) cov_record_clear_event++;
        if (status_cleared[ST_UE] && ue_n > 0) cov_record_clear_event++;
        if (status_cleared[ST_IRQ] && ue_n > 0) cov_irq_clear_event++;
        if (write_ctrl && ue_n > 0) cov_ctrl_write_event++;
        m_ce_count = saturating_add(m_ce_count, ce_n);
        m_ue_count = saturating_add(m_ue_count, ue_n);
        if (ce_pick >= 0) begin
          if (!m_status[ST_CE]) begin
            m_ce_record = '{
                st.events[ce_pick].syndrome,
                st.events[ce_pick].source,
                st.events[ce_pick].paddr
            };
            m_status[ST_CE] = 1'b1;
          end else cov_held_record++;
        end
        if (ue_pick >= 0) begin
          if (!m_status[ST_UE]) begin
            m_ue_record = '{
                st.events[ue_pick].syndrome,
                st.events[ue_pick].source,
                st.events[ue_pick].paddr
            };
            m_status[ST_UE] = 1'b1;
          end else cov_held_record++;
          m_status[ST_IRQ] = 1'b1;
        end
      end
    end
    if (low_at.exists(edge_number - 8)) low_at.delete(edge_number - 8);

    // Stage the events of this edge
    m_stage.push_back('{events, edge_number});

    // Response registered at a setup edge
    exp_access = 1'b0;
    if (psel && !penable) begin
      exp_access  = 1'b1;
      exp_pslverr = access_error(paddr, pwrite, pprot);
      exp_prdata  = (exp_pslverr || pwrite) ? 32'b0 : model_read(paddr);
      if (exp_pslverr) cov_error_response++;
    end
  endtask

  always @(posedge clk) model_edge();

  // Asynchronous assertion of presetn_i clears the model at once
  always @(negedge presetn) if (edge_number > 0) model_reset();

  // OUTPUT CHECKS
  // Run in the middle of each cycle, so they see the outputs of the last edge.
  task automatic check_outputs();
    logic pready_exp = presetn && high_edges > 0;
    logic irq_exp = presetn && m_status[ST_IRQ] && m_irq_en;
    checks++;
    if (pready !== pready_exp) fail($sformatf("pready_o is %b, expected %b", pready, pready_exp));
    if (err_irq !== irq_exp)
      fail($sformatf(
           "err_irq_o is %b, expected %b (STATUS %b, irq_en %b)",
           err_irq,
           irq_exp,
           m_status,
           m_irq_en
           ));
    if (exp_access) begin
      if (prdata !== exp_prdata || pslverr !== exp_pslverr)
        fail($sformatf(
             "access to %h (write %b): prdata %h pslverr %b, expected %h %b",
             paddr,
             pwrite,
             prdata,
             pslverr,
             exp_prdata,
             exp_pslverr
             ));
    end else if (prdata !== 32'b0)
      fail($sformatf("prdata_o is %h outside an access phase", prdata));
  endtask

  // STIMULUS
  function automatic lcr_err_event_t random_event(int percent);
    lcr_err_event_t ev;
    ev.valid = $urandom_range(99) < percent;
    ev.uncorrectable = $urandom_range(99) < ue_percent;
    ev.source = lcr_err_src_e'($urandom_range(3));
    ev.syndrome = 8'($urandom);
    ev.paddr = {24'($urandom), 32'($urandom)};
    return ev;
  endfunction

  // Wait for the middle of the next cycle, check, and drive the events that the next edge samples.
  task automatic tick();
    @(negedge clk);
    check_outputs();
    if (scheduled.exists(edge_number + 1)) begin
      events = scheduled[edge_number+1];
      scheduled.delete(edge_number + 1);
    end else begin
      for (int port = 0; port < ERR_PORTS; port++)
      events[port] = random_event(random_events ? event_percent : 0);
    end
  endtask

  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = $urandom;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
  endtask

  // Setup phase from the current point, access phase next; returns after the access edge
  task automatic apb_access(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, logic [2:0] prot, output logic [31:0] rdata,
                            output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    pprot = prot;
    tick();
    rdata = prdata;
    err = pslverr;
    penable = 1'b1;
    tick();
    apb_idle();
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    logic err;
    apb_access(1'b0, addr, 32'($urandom), 4'($urandom), 3'b001 | 3'($urandom), rdata, err);
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, wdata, strb, 3'b001 | 3'($urandom), rdata, err);
  endtask

  task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, string what);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    checks++;
    if (rdata !== value) fail($sformatf("%s: read %h, expected %h", what, rdata, value));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic lcr_err_event_t make_event(logic uncorrectable, lcr_err_src_e source,
                                                logic [7:0] syndrome, pa_t paddr);
    return
    '{
        valid: 1'b1,
        uncorrectable: uncorrectable,
        source: source,
        syndrome: syndrome,
        paddr: paddr
    }
    ;
  endfunction

  // Events for the k-th edge from now; the next edge takes the ports as driven now
  task automatic post(int k, lcr_err_event_t [ERR_PORTS-1:0] ev);
    if (k == 1) events = ev;
    else scheduled[edge_number+longint'(k)] = ev;
  endtask

  // Reset both domains and release them together
  task automatic full_reset();
    apb_idle();
    presetn = 1'b0;
    rst_n   = 1'b0;
    idle(4);
    presetn = 1'b1;
    rst_n   = 1'b1;
    idle(4);
  endtask

  // DIRECTED
  task automatic directed_reset_values();
    logic [31:0] rdata;
    logic err;
    expect_read(A_ID, ID_VALUE, "ID");
    expect_read(A_CTRL, 32'h1, "CTRL after reset");
    expect_read(A_STATUS, 32'h0, "STATUS after reset");
    expect_read(A_CE_COUNT, 0, "CE_COUNT after reset");
    expect_read(A_UE_COUNT, 0, "UE_COUNT after reset");
    expect_read(A_CE_INFO, 0, "CE_INFO after reset");
    expect_read(A_CE_ADDR_LO, 0, "CE_ADDR_LO after reset");
    expect_read(A_CE_ADDR_HI, 0, "CE_ADDR_HI after reset");
    expect_read(A_UE_INFO, 0, "UE_INFO after reset");
    expect_read(A_UE_ADDR_LO, 0, "UE_ADDR_LO after reset");
    expect_read(A_UE_ADDR_HI, 0, "UE_ADDR_HI after reset");

    // Back-to-back accesses, no idle cycle between
    for (int i = 0; i < 11; i++) begin
      apb_access(1'b0, 12'(4 * i), 0, 4'hF, 3'b001, rdata, err);
      checks++;
      if (err) fail($sformatf("read of %h answered with an error", 4 * i));
    end
  endtask

  task automatic directed_errors();
    logic [31:0] rdata;
    logic err;
    logic [APB_ADDR_W-1:0] unmapped[] = '{
        12'h02C,
        12'h030,
        12'h001,
        12'h002,
        12'h003,
        12'h005,
        12'h00A,
        12'h00F,
        12'h029,
        12'h100,
        12'h800,
        12'hFFC,
        12'hFFF
    };

    // Unprivileged accesses to every register
    for (int i = 0; i < 11; i++) begin
      apb_access(1'b0, 12'(4 * i), 0, 4'hF, 3'b110, rdata, err);
      checks++;
      if (!err || rdata !== 0)
        fail($sformatf("unprivileged read of %h: err %b data %h", 4 * i, err, rdata));
      apb_access(1'b1, 12'(4 * i), 32'hFFFF_FFFF, 4'hF, 3'b000, rdata, err);
      checks++;
      if (!err) fail($sformatf("unprivileged write of %h not refused", 4 * i));
    end
    expect_read(A_CTRL, 32'h1, "CTRL after an unprivileged write of 0");

    // Unmapped and unaligned
    foreach (unmapped[i]) begin
      apb_access(1'b0, unmapped[i], 0, 4'hF, 3'b001, rdata, err);
      checks++;
      if (!err || rdata !== 0)
        fail($sformatf("read of unmapped %h: err %b data %h", unmapped[i], err, rdata));
      apb_access(1'b1, unmapped[i], 0, 4'hF, 3'b111, rdata, err);
      checks++;
      if (!err) fail($sformatf("write of unmapped %h not refused", unmapped[i]));
    end

    // Writes to read-only registers
    begin
      logic [APB_ADDR_W-1:0] ro[] = '{
          A_ID,
          A_CE_INFO,
          A_CE_ADDR_LO,
          A_CE_ADDR_HI,
          A_UE_INFO,
          A_UE_ADDR_LO,
          A_UE_ADDR_HI
      };
      foreach (ro[i]) begin
        apb_access(1'b1, ro[i], 32'hFFFF_FFFF, 4'hF, 3'b001, rdata, err);
        checks++;
        if (!err || rdata !== 0)
          fail($sformatf("write of read-only %h: err %b data %h", ro[i], err, rdata));
      end
    end

    // Writes that are not errors answer with zero data
    apb_access(1'b1, A_CTRL, 32'h1, 4'hF, 3'b001, rdata, err);
    checks++;
    if (err || rdata !== 0) fail($sformatf("write of CTRL: err %b data %h", err, rdata));

    // Byte 0 strobe gates CTRL and STATUS
    apb_write(A_CTRL, 32'h0, 4'b1110);
    expect_read(A_CTRL, 32'h1, "CTRL after a write without strobe 0");
    apb_write(A_CTRL, 32'hFFFF_FFFE, 4'b0001);
    expect_read(A_CTRL, 32'h0, "CTRL after writing 0");
    apb_write(A_CTRL, 32'hFFFF_FFFF, 4'b0001);
    expect_read(A_CTRL, 32'h1, "CTRL after writing all ones, unused bits");
    for (int i = 0; i < 11; i++)
      expect_read(12'(4 * i), model_read(12'(4 * i)), "register after refused writes");
  endtask

  // Event sampled at edge n: visible to a read set up at n+3, not n+2
  task automatic directed_event_timing();
    lcr_err_event_t [ERR_PORTS-1:0] ev;
    logic [31:0] rdata;
    ev = '0;
    ev[2] = make_event(1'b0, ERR_SRC_DRAIN, 8'h5A, 56'hAB_CDEF_0123_4567);

    // Setup at n+2 sees the old count
    post(1, ev);
    idle(2);
    apb_read(A_CE_COUNT, rdata);
    checks++;
    if (rdata !== 0) fail($sformatf("CE_COUNT read set up at n+2 is %0d, expected 0", rdata));
    expect_read(A_CE_COUNT, 1, "CE_COUNT after one event");
    expect_read(A_STATUS, 32'h1, "STATUS after one corrected event");
    expect_read(A_CE_INFO, 32'h15A, "CE_INFO");
    expect_read(A_CE_ADDR_LO, 32'h0123_4567, "CE_ADDR_LO");
    expect_read(A_CE_ADDR_HI, 32'h00AB_CDEF, "CE_ADDR_HI");

    // Setup at n+3 sees the new count
    post(1, ev);
    idle(3);
    apb_read(A_CE_COUNT, rdata);
    checks++;
    if (rdata !== 2) fail($sformatf("CE_COUNT read set up at n+3 is %0d, expected 2", rdata));

    // Interrupt rises at n+3
    ev[2] = make_event(1'b1, ERR_SRC_DRAIN, 8'hC3, 56'h12_3456_789A_BCDE);
    post(1, ev);
    for (int k = 0; k < 3; k++) begin
      tick();
      checks++;
      if (err_irq !== 1'b0) fail($sformatf("err_irq_o rose at edge n+%0d", k));
    end
    tick();
    checks++;
    if (err_irq !== 1'b1) fail("err_irq_o did not rise at edge n+3");
    expect_read(A_STATUS, 32'h7, "STATUS after an uncorrected event");
    expect_read(A_UE_INFO, 32'h1C3, "UE_INFO");
    expect_read(A_UE_ADDR_LO, 32'h789A_BCDE, "UE_ADDR_LO");
    expect_read(A_UE_ADDR_HI, 32'h0012_3456, "UE_ADDR_HI");
    expect_read(A_CE_COUNT, 2, "CE_COUNT unchanged by an uncorrected event");
    expect_read(A_UE_COUNT, 1, "UE_COUNT");

    // Interrupt enable masks the output only
    apb_write(A_CTRL, 0);
    checks++;
    if (err_irq !== 1'b0) fail("err_irq_o high with irq_en clear");
    apb_write(A_CTRL, 1);
    checks++;
    if (err_irq !== 1'b1) fail("err_irq_o low with irq_en set and irq pending");
    apb_write(A_STATUS, 32'h4);
    checks++;
    if (err_irq !== 1'b0) fail("err_irq_o high after clearing STATUS.irq");
    expect_read(A_STATUS, 32'h3, "STATUS after clearing irq");
  endtask

  // Several events in one cycle, pick order and held records
  task automatic directed_multi();
    lcr_err_event_t [ERR_PORTS-1:0] ev;
    apb_write(A_STATUS, 32'h7);
    apb_write(A_CE_COUNT, 0);
    apb_write(A_UE_COUNT, 0);

    // Five corrected: lowest source wins over port order
    ev = '0;
    ev[0] = make_event(1'b0, ERR_SRC_TAG, 8'h01, 56'h1);
    ev[1] = make_event(1'b0, ERR_SRC_DRAIN, 8'h02, 56'h2);
    ev[2] = make_event(1'b0, ERR_SRC_PROBE_EVICT, 8'h03, 56'h3);
    ev[3] = make_event(1'b0, ERR_SRC_DRAIN, 8'h04, 56'h4);
    ev[4] = make_event(1'b0, ERR_SRC_TAG, 8'h05, 56'h5);
    post(1, ev);
    idle(4);
    expect_read(A_CE_COUNT, 5, "five corrected events in one cycle");
    expect_read(A_CE_INFO, 32'h102, "pick of source 1 at port 1 over port 3");
    expect_read(A_CE_ADDR_LO, 32'h2, "address of the picked event");

    // A second group does not replace a valid record
    ev = '0;
    ev[0] = make_event(1'b0, ERR_SRC_LOAD, 8'h11, 56'h11);
    ev[1] = make_event(1'b1, ERR_SRC_TAG, 8'h12, 56'h12);
    ev[2] = make_event(1'b1, ERR_SRC_PROBE_EVICT, 8'h13, 56'h13);
    ev[3] = make_event(1'b1, ERR_SRC_PROBE_EVICT, 8'h14, 56'h14);
    post(1, ev);
    idle(4);
    expect_read(A_CE_COUNT, 6, "mixed group, corrected");
    expect_read(A_UE_COUNT, 3, "mixed group, uncorrected");
    expect_read(A_CE_INFO, 32'h102, "corrected record held while valid");
    expect_read(A_UE_INFO, 32'h213, "uncorrected pick of source 2, port 2");
    expect_read(A_STATUS, 32'h7, "both records and irq");

    // Same source on both load pipes: pipe 0 first
    apb_write(A_STATUS, 32'h3);
    expect_read(A_CE_INFO, 32'h102, "record kept after its valid bit is cleared");
    ev = '0;
    ev[1] = make_event(1'b0, ERR_SRC_LOAD, 8'h21, 56'h21);
    ev[0] = make_event(1'b0, ERR_SRC_LOAD, 8'h20, 56'h20);
    ev[3] = make_event(1'b1, ERR_SRC_LOAD, 8'h23, 56'h23);
    ev[2] = make_event(1'b1, ERR_SRC_LOAD, 8'h22, 56'h22);
    post(1, ev);
    idle(4);
    expect_read(A_CE_INFO, 32'h020, "pipe 0 before pipe 1");
    expect_read(A_UE_INFO, 32'h022, "port 2 before port 3");
  endtask

  // A write and an event update on one edge: the write acts first
  // Events posted for the next edge update at the access edge of a write set up two ticks later.
  task automatic directed_same_edge();
    lcr_err_event_t [ERR_PORTS-1:0] ev;
    logic [31:0] rdata;
    logic err;

    // Count writes
    ev = '0;
    ev[0] = make_event(1'b0, ERR_SRC_LOAD, 8'h31, 56'h31);
    ev[1] = make_event(1'b0, ERR_SRC_LOAD, 8'h32, 56'h32);
    ev[3] = make_event(1'b1, ERR_SRC_TAG, 8'h33, 56'h33);
    post(1, ev);
    idle(2);
    apb_access(1'b1, A_CE_COUNT, 32'h1234, 4'h0, 3'b001, rdata, err);
    expect_read(A_CE_COUNT, 2, "count written on the edge of two events");
    post(1, ev);
    idle(2);
    apb_write(A_UE_COUNT, 32'hFFFF_FFFF);
    expect_read(A_UE_COUNT, 1, "count written on the edge of one event");

    // Record clear meets an event
    ev = '0;
    ev[2] = make_event(1'b0, ERR_SRC_DRAIN, 8'h44, 56'h44);
    ev[3] = make_event(1'b1, ERR_SRC_PROBE_EVICT, 8'h45, 56'h45);
    post(1, ev);
    idle(2);
    apb_write(A_STATUS, 32'h3);
    expect_read(A_STATUS, 32'h7, "record bits stay set when an event meets their clear");
    expect_read(A_CE_INFO, 32'h144, "new corrected record");
    expect_read(A_UE_INFO, 32'h245, "new uncorrected record");

    // Irq clear meets an uncorrected event
    ev = '0;
    ev[1] = make_event(1'b1, ERR_SRC_LOAD, 8'h46, 56'h46);
    post(1, ev);
    idle(2);
    apb_write(A_STATUS, 32'h4);
    expect_read(A_STATUS, 32'h7, "irq stays set when an uncorrected event meets its clear");
    checks++;
    if (err_irq !== 1'b1) fail("err_irq_o dropped by an irq clear that met an event");

    // CTRL write meets an uncorrected event
    apb_write(A_STATUS, 32'h4);
    post(1, ev);
    idle(2);
    apb_write(A_CTRL, 32'h0);
    checks++;
    if (err_irq !== 1'b0) fail("err_irq_o high with the new irq_en clear");
    expect_read(A_STATUS, 32'h7, "irq set under irq_en clear");
    apb_write(A_STATUS, 32'h4);
    post(1, ev);
    idle(2);
    apb_write(A_CTRL, 32'h1);
    checks++;
    if (err_irq !== 1'b1)
      fail("err_irq_o low with the new irq_en set and an event on the same edge");
    apb_write(A_STATUS, 32'h7);
  endtask

  // presetn_i alone in mid-traffic
  task automatic directed_preset();
    lcr_err_event_t [ERR_PORTS-1:0] ev;
    lcr_err_event_t [ERR_PORTS-1:0] ev_first;

    // Fill the log, then reset the APB domain with events in flight and a read in its access phase
    for (int i = 0; i < ERR_PORTS; i++)
      ev[i] = make_event(1'(i[0]), lcr_err_src_e'(i % 4), 8'(i), 56'(i));
    post(1, ev);
    post(2, ev);
    idle(6);
    post(1, ev);
    post(2, ev);
    tick();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_CE_COUNT;
    pprot = 3'b001;
    tick();
    penable = 1'b1;
    #1;
    presetn = 1'b0;
    apb_idle();
    cov_preset_pulse++;
    random_events = 1'b1;
    event_percent = 60;
    idle(3);
    checks++;
    if (pready !== 1'b0 || err_irq !== 1'b0) fail("pready_o or err_irq_o high in presetn_i reset");

    // First access and first events right after release: the first high edge drops, the next logs
    random_events = 1'b0;
    ev_first = '0;
    ev_first[0] = make_event(1'b1, ERR_SRC_TAG, 8'h77, 56'h77);
    ev_first[1] = make_event(1'b0, ERR_SRC_TAG, 8'h78, 56'h78);
    ev = '0;
    ev[0] = make_event(1'b1, ERR_SRC_PROBE_EVICT, 8'h79, 56'h79);
    post(1, ev_first);
    post(2, ev);
    presetn = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_CTRL;
    pprot = 3'b001;
    tick();
    checks++;
    if (pready !== 1'b1) fail("pready_o low after the first edge with presetn_i high");
    if (prdata !== 32'h1 || pslverr !== 1'b0)
      fail($sformatf("first access after presetn_i: CTRL %h, pslverr %b", prdata, pslverr));
    penable = 1'b1;
    tick();
    apb_idle();
    expect_read(A_CE_COUNT, 0, "events of the first high edge dropped");
    expect_read(A_UE_COUNT, 1, "events of the second high edge logged");
    expect_read(A_UE_INFO, 32'h279, "record of the first logged event");
  endtask

  // rst_ni alone in mid-traffic, and an event in the first cycle after it
  task automatic directed_lsu_reset();
    lcr_err_event_t [ERR_PORTS-1:0] ev;
    ev = '0;
    ev[0] = make_event(1'b0, ERR_SRC_LOAD, 8'h90, 56'h90);
    apb_write(A_STATUS, 32'h7);
    apb_write(A_CE_COUNT, 0);
    apb_write(A_UE_COUNT, 0);

    // rst_ni falls between edges k and k+1: events of k-2 and k-1 are kept, k and k+1 lost
    for (int i = 1; i <= 4; i++) post(i, ev);
    idle(3);
    rst_n = 1'b0;
    cov_rst_pulse++;
    idle(3);

    // First high edge r drops its events, r+1 logs
    rst_n = 1'b1;
    post(1, ev);
    post(2, ev);
    idle(6);
    expect_read(A_CE_COUNT, 3, "events at k-2, k-1 and r+1 logged, k, k+1 and r dropped");
    expect_read(A_CE_INFO, 32'h090, "log kept through rst_ni");

    // APB accesses while rst_ni is low
    rst_n = 1'b0;
    expect_read(A_ID, ID_VALUE, "ID read with rst_ni low");
    expect_read(A_CE_COUNT, 3, "count kept with rst_ni low");
    apb_write(A_CE_COUNT, 0);
    expect_read(A_CE_COUNT, 0, "count cleared with rst_ni low");
    tick();
    rst_n = 1'b1;
    idle(4);
  endtask

  // RANDOM
  task automatic random_traffic(int cycles);
    logic [31:0] rdata;
    logic err;
    int end_edge = int'(edge_number) + cycles;
    random_events = 1'b1;
    while (int'(edge_number) < end_edge) begin
      int choice = $urandom_range(99);

      // Phases of event rate and reset pulses
      if ($urandom_range(999) < 4) begin
        event_percent = $urandom_range(3) == 0 ? 80 : $urandom_range(15);
        ue_percent = $urandom_range(60);
      end
      if ($urandom_range(999) < 6) begin
        rst_n = 1'b0;
        cov_rst_pulse++;
        fork
          begin
            int hold = $urandom_range(1, 6);
            repeat (hold) @(negedge clk);
            rst_n = 1'b1;
          end
        join_none
      end
      if ($urandom_range(9999) < 8 && presetn) begin
        int hold = $urandom_range(1, 4);
        // Possibly in the middle of a transfer
        if ($urandom_range(1) == 1) begin
          psel = 1'b1;
          penable = 1'b0;
          pwrite = 1'($urandom);
          paddr = 12'(4 * $urandom_range(10));
          pwdata = $urandom;
          pstrb = 4'hF;
          pprot = 3'b001;
          tick();
          if ($urandom_range(1) == 1) begin
            penable = 1'b1;
            #1;
          end
        end
        presetn = 1'b0;
        cov_preset_pulse++;
        #1;
        apb_idle();
        idle(hold);
        presetn = 1'b1;
        tick();
        continue;
      end

      if (choice < 35) idle($urandom_range(0, 3));
      else if (choice < 80) begin
        logic [APB_ADDR_W-1:0] addr = $urandom_range(
            9
        ) == 0 ? 12'($urandom) : 12'(4 * $urandom_range(
            10
        ));
        apb_access(1'b0, addr, $urandom, 4'($urandom), $urandom_range(19) == 0 ? 3'b000 : 3'b001,
                   rdata, err);
      end else begin
        logic [APB_ADDR_W-1:0] addr;
        logic [31:0] wdata = $urandom;
        case ($urandom_range(
            9
        ))
          0, 1, 2: addr = A_STATUS;
          3: addr = A_CTRL;
          4, 5: addr = A_CE_COUNT;
          6, 7: addr = A_UE_COUNT;
          8: addr = 12'(4 * $urandom_range(10));
          default: addr = 12'($urandom);
        endcase
        if (addr == A_CTRL) wdata[0] = $urandom_range(3) != 0;
        apb_access(1'b1, addr, wdata, 4'($urandom), $urandom_range(19) == 0 ? 3'b110 : 3'b001,
                   rdata, err);
      end
    end
    random_events = 1'b0;
    rst_n = 1'b1;
    idle(8);
  endtask

  // MAIN
  initial begin
    checks = 0;
    errors = 0;
    {events_logged, events_dropped, cov_multi, cov_count_write_event, cov_record_clear_event} = '0;
    {cov_irq_clear_event, cov_ctrl_write_event, cov_error_response, cov_held_record} = '0;
    {cov_rst_pulse, cov_preset_pulse} = '0;
    edge_number = 0;
    event_percent = 0;
    ue_percent = 30;
    random_events = 1'b0;
    events = '0;
    model_reset();
    full_reset();

    directed_reset_values();
    directed_errors();
    directed_event_timing();
    directed_multi();
    directed_same_edge();
    directed_preset();
    directed_lsu_reset();

    event_percent = 10;
    random_traffic(RANDOM_CYCLES);

    $display("events logged %0d, dropped %0d; several in one cycle %0d, held records %0d",
             events_logged, events_dropped, cov_multi, cov_held_record);
    $display(
        "same edge: count write %0d, record clear %0d, irq clear %0d, ctrl write %0d; error responses %0d",
        cov_count_write_event, cov_record_clear_event, cov_irq_clear_event, cov_ctrl_write_event,
        cov_error_response);
    $display("rst_ni pulses %0d, presetn_i pulses %0d", cov_rst_pulse, cov_preset_pulse);
    if (cov_multi == 0 || cov_count_write_event == 0 || cov_record_clear_event == 0 || cov_irq_clear_event == 0 ||
        cov_ctrl_write_event == 0 || cov_error_response == 0 || cov_held_record == 0 || cov_rst_pulse < 2 ||
        cov_preset_pulse < 2 || events_dropped == 0)
      fail("a case of the test plan was never reached");

    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
