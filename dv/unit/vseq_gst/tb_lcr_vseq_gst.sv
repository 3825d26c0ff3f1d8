// Unit testbench of the group store engine against a byte-wise model of the store's windows.
module tb_lcr_vseq_gst;
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;

  localparam int unsigned OPS = 600;
  localparam int unsigned OP_TIMEOUT = 20000;
  localparam int unsigned LANE_CYCLES = 4;  // issue to outcome, as through V1 to V3 and the outcome register

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // DUT
  logic                              start;
  logic            [    VSLOT_W-1:0] start_slot;
  logic            [     VREG_W-1:0] start_vd;
  xword_t                            start_base;
  logic            [            3:0] start_rows;
  lcr_vgrp_op_t                      start_op;
  logic            [     VSLOTS-1:0] kill;
  logic                              busy;
  logic            [   LD_PIPES-1:0] pipe_busy;
  logic            [   LD_PIPES-1:0] take;
  lcr_vacc_t                         acc;
  epoch_t                            epoch;
  logic            [   LD_PIPES-1:0] res_valid;
  lcr_vacc_t       [   LD_PIPES-1:0] res_acc;
  lcr_vres_t       [   LD_PIPES-1:0] res;
  logic                              wake;
  logic                              rd_valid;
  logic                              rd_ready;
  lcr_vrf_rd_req_t                   rd_req;
  logic                              rd_due;
  logic                              rsp_valid;
  logic            [       VLEN-1:0] rsp_data;
  logic                              csb_valid;
  logic                              csb_ready;
  logic            [LINE_ADDR_W-1:0] csb_line;
  logic            [ LINE_BYTES-1:0] csb_mask;
  csb_word_t                         csb_word;
  logic                              done;
  logic                              fallback;
  logic            [       VL_W-1:0] fallback_elem;

  assign kill = '0;

  lcr_vseq_gst u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (start),
      .start_slot_i      (start_slot),
      .start_vd_i        (start_vd),
      .start_base_i      (start_base),
      .start_rows_i      (start_rows),
      .start_op_i        (start_op),
      .kill_i            (kill),
      .busy_o            (busy),
      .pipe_busy_i       (pipe_busy),
      .take_o            (take),
      .acc_o             (acc),
      .epoch_o           (epoch),
      .res_valid_i       (res_valid),
      .res_acc_i         (res_acc),
      .res_i             (res),
      .wake_i            (wake),
      .rd_allow_i        (1'b1),
      .vrf_rd_valid_o    (rd_valid),
      .vrf_rd_ready_i    (rd_ready),
      .vrf_rd_o          (rd_req),
      .rd_due_o          (rd_due),
      .vrf_rd_rsp_valid_i(rsp_valid),
      .vrf_rd_rsp_data_i (rsp_data),
      .csb_wr_valid_o    (csb_valid),
      .csb_wr_ready_i    (csb_ready),
      .csb_wr_line_o     (csb_line),
      .csb_wr_mask_o     (csb_mask),
      .csb_wr_word_o     (csb_word),
      .done_o            (done),
      .fallback_o        (fallback),
      .fallback_elem_o   (fallback_elem)
  );

  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: [cycle %0d] %s", cycle, message);
  endfunction

  // VECTOR REGISTERS
  logic [VLEN-1:0] vreg[1<<VREG_W];

  // OPERATION UNDER TEST
  longint unsigned op_base;
  int op_rows;
  int op_dlog;
  int op_lo;
  int op_hi;
  bit op_vm;
  int op_vd;
  int op_vmask;
  longint unsigned fault_va;  // windows at or above it fault, as at an unmapped page
  int retry_pct;
  int refuse_pct;  // chance that a full CSB starts in a cycle
  int refuse_max;  // longest run of refused cycles

  function automatic bit active(int m);
    if (m < 0 || m >= op_rows * 32 || m < op_lo || m >= op_hi) return 0;
    return op_vm || vreg[op_vmask][m>>op_dlog];
  endfunction

  function automatic logic [7:0] data_byte(int m);
    return vreg[op_vd+m/32][8*(m%32)+:8];
  endfunction

  // VRF MODEL
  // Requests are answered in order, one to four cycles after they are taken, at most one answer a cycle.
  typedef struct {
    int reg_index;
    longint unsigned due;
  } vrf_answer_t;
  vrf_answer_t vrf_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      vrf_queue.delete();
    end else if (rd_valid && rd_ready) begin
      automatic longint unsigned due = cycle + 1 + $urandom_range(0, 3);
      if (vrf_queue.size() > 0 && vrf_queue[$].due >= due) due = vrf_queue[$].due + 1;
      vrf_queue.push_back('{int'(rd_req.vreg), due});
    end
  end

  always @(negedge clk) begin
    rd_ready  <= $urandom_range(0, 99) < 70;
    rsp_valid <= 1'b0;
    if (rst_n && vrf_queue.size() > 0 && vrf_queue[0].due <= cycle) begin
      rsp_valid <= 1'b1;
      rsp_data  <= vreg[vrf_queue[0].reg_index];
      void'(vrf_queue.pop_front());
    end
  end

  // LANE MODEL
  // An issued window returns LANE_CYCLES later, done, retried or faulted. Translation is the identity.
  typedef struct {
    lcr_vacc_t acc;
    int pipe;
    longint unsigned due;
  } lane_entry_t;
  lane_entry_t lanes[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      lanes.delete();
    end else if (take != '0) begin
      if (take == 2'b11) fail("a window took both pipes");
      if ((take & pipe_busy) != '0) fail("a window took a pipe held by a replay");
      lanes.push_back('{acc, take[1] ? 1 : 0, cycle + LANE_CYCLES});
    end
  end

  always @(negedge clk) begin
    pipe_busy <= {$urandom_range(0, 99) < 20, $urandom_range(0, 99) < 25};
    wake      <= $urandom_range(0, 99) < 10;
    res_valid <= '0;
    if (rst_n && lanes.size() > 0 && lanes[0].due <= cycle) begin
      automatic lane_entry_t entry = lanes.pop_front();
      automatic lcr_vres_t   outcome = '0;
      outcome.pa = pa_t'(entry.acc.va);
      if (entry.acc.grp.win_va >= fault_va) begin
        outcome.outcome = VOUT_FAULT;
        outcome.cause   = CAUSE_ST_PAGE;
      end else if ($urandom_range(0, 99) < retry_pct) begin
        outcome.outcome = VOUT_RETRY;
        outcome.wake    = $urandom_range(0, 1) ? VWAKE_EVENT : VWAKE_NOW;
      end else begin
        outcome.outcome = VOUT_DONE;
      end
      res_valid[entry.pipe] <= 1'b1;
      res_acc[entry.pipe]   <= entry.acc;
      res[entry.pipe]       <= outcome;
    end
  end

  // CSB MODEL
  // The CSB is full for runs of 1 to refuse_max cycles, and takes a write in any other cycle. Windows
  // must arrive in address order.
  logic [7:0] mem[longint unsigned];
  bit written[longint unsigned];
  int refused_left;
  longint unsigned refused_cycles;
  int faults_while_refused;
  longint unsigned last_write;

  always @(negedge clk) begin
    if (!rst_n) begin
      refused_left = 0;
    end else if (refused_left > 0) begin
      refused_left--;
    end else if ($urandom_range(0, 99) < refuse_pct) begin
      refused_left = $urandom_range(1, refuse_max);
    end
    csb_ready <= refused_left == 0;
  end

  always @(posedge clk) begin
    if (rst_n && csb_valid && !csb_ready) refused_cycles++;
    for (int pipe = 0; pipe < LD_PIPES; pipe++)
    if (rst_n && res_valid[pipe] && res[pipe].outcome == VOUT_FAULT && csb_valid && !csb_ready)
      faults_while_refused++;
    if (rst_n && csb_valid && csb_ready) begin
      automatic longint unsigned window = {csb_line, 6'd0} + (csb_mask[31:0] == '0 ? 32 : 0);
      if (written.size() > 0 && window <= last_write)
        fail($sformatf("window %h written after window %h", window, last_write));
      last_write = window;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (csb_mask[b]) begin
          automatic longint unsigned address = {csb_line, 6'(b)};
          if (written.exists(address)) fail($sformatf("byte %h written twice", address));
          written[address] = 1;
          mem[address] = csb_word[8*(b%CSB_WR_BYTES)+:8];
        end
      end
    end
  end

  // CHECK OF ONE OPERATION
  // Expected bytes come from the data group and the active rule, window by window.
  task automatic check_op(bit fell_back, int got_elem);
    int offset = int'(op_base % 32);
    longint unsigned first = op_base - longint'(offset);
    int windows = op_rows + (offset != 0);
    int stop_byte = op_rows * 32 + 32;
    int expected_elem;
    bit faults = 0;

    // The first window with an active byte at or above the faulting address stops the store.
    for (int w = 0; w < windows && !faults; w++) begin
      bit any = 0;
      for (int j = 0; j < 32; j++) any |= active(32 * w + j - offset);
      if (any && first + 32 * w >= fault_va) begin
        faults = 1;
        stop_byte = 32 * w - offset;
        if (stop_byte < 0) stop_byte = 0;
      end
    end
    expected_elem = stop_byte >> op_dlog;

    if (fell_back != faults)
      fail($sformatf(
           "ended with fallback %0b, expected %0b (base %h rows %0d dlog %0d lo %0d hi %0d vm %0b fault %h)",
           fell_back,
           faults,
           op_base,
           op_rows,
           op_dlog,
           op_lo,
           op_hi,
           op_vm,
           fault_va
           ));
    if (fell_back && faults && got_elem != expected_elem)
      fail($sformatf("fallback at element %0d, expected %0d", got_elem, expected_elem));

    foreach (written[address]) begin
      longint signed m = longint'(address) - longint'(op_base);
      checks++;
      if (m < 0 || m >= stop_byte || !active(int'(m))) begin
        fail($sformatf(
             "byte %h (data byte %0d) written, which is not active or past the stop", address, m));
      end else if (mem[address] !== data_byte(int'(m))) begin
        fail($sformatf("byte %h = %h, expected %h", address, mem[address], data_byte(int'(m))));
      end
    end
    for (int m = 0; m < op_rows * 32 && m < stop_byte; m++) begin
      if (active(m) && !written.exists(op_base + longint'(m))) begin
        fail($sformatf("active data byte %0d not written", m));
      end
    end
  endtask

  // STIMULUS
  initial begin
    automatic int done_ops = 0;
    automatic int fallbacks = 0;

    rst_n = 1'b0;
    start = 1'b0;
    start_slot = '0;
    start_vd = '0;
    start_base = '0;
    start_rows = '0;
    start_op = '0;
    rd_ready = 1'b0;
    rsp_valid = 1'b0;
    res_valid = '0;
    csb_ready = 1'b1;
    refuse_pct = 0;
    refuse_max = 1;
    refused_cycles = 0;
    faults_while_refused = 0;
    pipe_busy = '0;
    wake = 1'b0;
    for (int r = 0; r < (1 << VREG_W); r++) begin
      for (int k = 0; k < VLEN / 32; k++) vreg[r][32*k+:32] = $urandom();
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int n = 0; n < OPS; n++) begin
      int vlmax;
      int vl;
      int vstart;
      int density;
      automatic bit ended = 0;
      automatic bit fell_back = 0;
      automatic int got_elem = 0;
      automatic longint unsigned waited = 0;

      // operation
      op_dlog = $urandom_range(0, 3);
      op_rows = $urandom_range(1, 8);
      vlmax = op_rows * 32 >> op_dlog;
      vl = $urandom_range(0, 3) == 0 ? vlmax : $urandom_range(0, vlmax);
      vstart = $urandom_range(0, 3) == 0 ? $urandom_range(0, vlmax) : 0;
      op_lo = vstart << op_dlog;
      op_hi = vl << op_dlog;
      op_vm = $urandom_range(0, 1);
      op_vd = $urandom_range(0, (1 << VREG_W) - op_rows);
      op_vmask = $urandom_range(0, (1 << VREG_W) - 1);
      density = $urandom_range(0, 3);
      if (!op_vm) begin
        for (int k = 0; k < VLEN; k++) begin
          vreg[op_vmask][k] = density == 0 ? 1'b0 : $urandom_range(0, 3) < density;
        end
      end
      op_base = 64'h8000_0000 + 64'(n) * 64'h1000 + 64'($urandom_range(0, 1023));
      op_base = op_base & ~((64'd1 << op_dlog) - 1);
      fault_va = $urandom_range(0, 2) == 0 ?
          op_base - op_base % 32 + 32 * $urandom_range(0, op_rows) : '1;
      retry_pct = $urandom_range(0, 1) ? 0 : $urandom_range(5, 30);
      case ($urandom_range(
          0, 3
      ))
        0: begin
          refuse_pct = 0;
          refuse_max = 1;
        end
        1: begin
          refuse_pct = 30;
          refuse_max = 3;
        end
        2: begin
          refuse_pct = 10;
          refuse_max = 60;
        end
        default: begin
          refuse_pct = 50;
          refuse_max = 200;
        end
      endcase
      mem.delete();
      written.delete();

      // start
      @(negedge clk);
      while (busy) @(negedge clk);
      start_slot = VSLOT_W'(n);
      start_vd = VREG_W'(op_vd);
      start_base = op_base;
      start_rows = 4'(op_rows);
      start_op = '0;
      start_op.vm = op_vm;
      start_op.vmask = VREG_W'(op_vmask);
      start_op.dlog = 2'(op_dlog);
      start_op.lo = GBYTE_W'(op_lo);
      start_op.hi = GBYTE_W'(op_hi);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;

      // end
      while (!ended && waited < OP_TIMEOUT) begin
        @(posedge clk);
        #1;
        waited++;
        if (done || fallback) begin
          ended = 1;
          fell_back = fallback;
          got_elem = int'(fallback_elem);
        end
      end
      if (!ended) begin
        fail($sformatf("operation %0d did not end (rows %0d, base %h)", n, op_rows, op_base));
        break;
      end
      repeat (2) @(posedge clk);
      if (busy || rd_due || csb_valid) fail("engine not idle after its end");
      check_op(fell_back, got_elem);
      if (fell_back) fallbacks++;
      else done_ops++;
    end

    $display(
        "group stores: %0d done, %0d handed over, %0d cycles with a write refused, %0d faults then",
        done_ops, fallbacks, refused_cycles, faults_while_refused);
    if (done_ops == 0 || fallbacks == 0) fail("no done or no hand-over reached");
    if (refused_cycles == 0) fail("no write was refused");
    if (faults_while_refused == 0) fail("no window faulted while a write was refused");
    if (errors == 0) $display("TEST PASSED %0d checks", checks);
    else $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
