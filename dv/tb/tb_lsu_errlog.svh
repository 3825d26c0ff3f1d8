// ERROR LOG TEST
localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
localparam logic [APB_ADDR_W-1:0] REG_CE_COUNT = 12'h00c;
localparam logic [APB_ADDR_W-1:0] REG_UE_COUNT = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_CE_INFO = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_CE_ADDR_LO = 12'h018;
localparam logic [APB_ADDR_W-1:0] REG_CE_ADDR_HI = 12'h01c;
localparam logic [APB_ADDR_W-1:0] REG_UE_INFO = 12'h020;
localparam logic [APB_ADDR_W-1:0] REG_UE_ADDR_LO = 12'h024;
localparam logic [APB_ADDR_W-1:0] REG_UE_ADDR_HI = 12'h028;
localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4c43_5201;
localparam logic [APB_DATA_W-1:0] CTRL_IRQ_EN = 32'h1;
localparam logic [APB_DATA_W-1:0] STATUS_CE_VALID = 32'h1;
localparam logic [APB_DATA_W-1:0] STATUS_UE_VALID = 32'h2;
localparam logic [APB_DATA_W-1:0] STATUS_IRQ = 32'h4;
localparam int LOG_SETTLE = 8;  // trap to register reads, past the log delay

// FILL FAULTS
// One word of one grant beat gets two bits flipped, or the whole beat gets the corrupt flag.
typedef struct {
  longint unsigned line;
  bit beat;
  int word;  // word within the beat
  int first;  // bits of the 72-bit code word, 64 and up are check bits
  int second;
  bit corrupt;
} fill_fault_t;

typedef struct {
  logic [7:0] syndrome;
  longint unsigned paddr;
} ue_record_t;

fill_fault_t fill_faults[$];
int applied_fault = -1;  // index into fill_faults of the beat now on the link
int unsigned faults_delivered;
bit grant_override;
lcr_gnt_t grant_to_lsu;

function automatic void flip_code_bit(ref logic [63:0] data, ref logic [7:0] check_byte,
                                      input int bit_index);
  if (bit_index < 64) data[bit_index] ^= 1'b1;
  else check_byte[bit_index-64] ^= 1'b1;
endfunction

function automatic lcr_gnt_t apply_fill_fault(lcr_gnt_t beat, fill_fault_t fault);
  logic [63:0] data = beat.data[64*fault.word+:64];
  logic [ 7:0] check_byte = beat.ecc[8*fault.word+:8];
  if (fault.corrupt) begin
    beat.corrupt = 1;
    return beat;
  end
  flip_code_bit(data, check_byte, fault.first);
  flip_code_bit(data, check_byte, fault.second);
  beat.data[64*fault.word+:64] = data;
  beat.ecc[8*fault.word+:8] = check_byte;
  return beat;
endfunction

function automatic bit fault_on_link(fill_fault_t fault);
  return u_l2.beat_offered && u_l2.response_active &&
      !(u_l2.current.op inside {GNT_DATA, GNT_PUTACK}) && fault.line == u_l2.current.line &&
      fault.beat == u_l2.current_beat;
endfunction

// The model registers its beat at the rising edge. The copy is taken at the falling edge, so the
// LSU samples the same beat with the fault applied.
always @(negedge clk) begin
  if (grant_override) begin
    lcr_gnt_t beat;
    beat = u_l2.beat_offered ? u_l2.beat_payload : '0;
    applied_fault = -1;
    foreach (fill_faults[i]) begin
      if (fault_on_link(fill_faults[i])) begin
        beat = apply_fill_fault(beat, fill_faults[i]);
        applied_fault = i;
      end
    end
    grant_to_lsu = beat;
  end
end

always @(posedge clk) begin
  if (grant_override && applied_fault >= 0 && gnt_valid && gnt_ready) begin
    fill_faults.delete(applied_fault);
    applied_fault = -1;
    faults_delivered++;
  end
end

function automatic bit fault_pending(longint unsigned line);
  foreach (fill_faults[i]) if (fill_faults[i].line == line) return 1;
  return 0;
endfunction

task automatic start_fill_faults();
  grant_override = 1;
  @(negedge clk);
  force gnt = grant_to_lsu;
endtask

task automatic stop_fill_faults();
  check(fill_faults.size() == 0, $sformatf(
        "%0d fill faults never reached the LSU", fill_faults.size()));
  @(negedge clk);
  release gnt;
  grant_override = 0;
endtask

// LOAD OUTCOME
int unsigned watched_writebacks;
lcr_ld_wb_t watched_wb;
bit watched_fault_seen;
lcr_head_fault_t watched_fault;
bit watching_loads;

// A head fault report can still appear in the cycle of a flush that kills its op and in the next one,
// and the ROB ignores it there, so the watcher does too.
bit flush_seen_q;

always @(posedge clk) begin
  flush_seen_q <= flush_valid;
  if (rst_n && watching_loads) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_wb_valid[p]) begin
        watched_writebacks++;
        watched_wb = ld_wb[p];
      end
      // A late cancel voids the writeback of the cycle before.
      if (ld_late_cancel_valid[p]) watched_writebacks--;
    end
    if (head_fault_valid && !flush_valid && !flush_seen_q && !watched_fault_seen) begin
      watched_fault_seen = 1;
      watched_fault = head_fault;
    end
  end
end

// A lone load of a fresh line whose fill carries the fault in one word. The record it should
// leave holds the syndrome of the faulty code word and the address of that word.
task automatic ue_load(input string name, input int offset, input int bytes, input int word,
                       input bit corrupt, output ue_record_t record);
  longint unsigned va = fresh_line();
  longint unsigned line = line_pa(va);
  longint unsigned word_pa = (line << 6) + 8 * word;
  logic [63:0] data = read_l2(word_pa, 8);
  logic [7:0] check_byte = ecc_encode(data);
  fill_fault_t fault;
  longint unsigned traps_before = u_rob.traps;
  ref_op op;

  fault.line = line;
  fault.beat = word / 4;
  fault.word = word % 4;
  fault.first = urange(0, 71);
  fault.second = (fault.first + urange(1, 71)) % 72;
  fault.corrupt = corrupt;
  flip_code_bit(data, check_byte, fault.first);
  flip_code_bit(data, check_byte, fault.second);
  record.syndrome = ecc_encode(data) ^ check_byte;
  record.paddr = word_pa;
  fill_faults.push_back(fault);
  ue_lines[line] = 0;

  watched_writebacks = 0;
  watched_fault_seen = 0;
  op = load(va + offset, bytes, 0, 0, 0);
  wait_idle(name);
  repeat (LOG_SETTLE) @(posedge clk);

  check(!fault_pending(line), $sformatf(
        "%s: the faulty beat of line %h was never taken", name, line << 6));
  check(watched_writebacks == 1, $sformatf(
        "%s: %0d writebacks, expected one", name, watched_writebacks));
  check(watched_wb.poison && watched_wb.fault, $sformatf(
        "%s: writeback with poison %b fault %b, expected 1 1",
        name,
        watched_wb.poison,
        watched_wb.fault
        ));
  check(watched_fault_seen && watched_fault.rob_idx == watched_wb.rob_idx, $sformatf(
        "%s: head fault seen %b for ROB %0d, expected one for ROB %0d",
        name,
        watched_fault_seen,
        watched_fault.rob_idx,
        watched_wb.rob_idx
        ));
  check(watched_fault.cause == CAUSE_HW_ERROR && watched_fault.tval == op.va(), $sformatf(
        "%s: head fault cause %0d tval %h, expected cause %0d tval %h",
        name,
        watched_fault.cause,
        watched_fault.tval,
        CAUSE_HW_ERROR,
        op.va()
        ));
  check(u_rob.traps == traps_before + 1 && !u_rob.load_values.exists(op.seq), $sformatf(
        "%s: the load committed instead of trapping", name));
  $display("case %s: load %h of %0d bytes, %s in word %0d, syndrome %h", name, op.va(), bytes,
           corrupt ? "corrupt beat" : $sformatf("bits %0d and %0d flipped", fault.first,
                                                fault.second), word, record.syndrome);
endtask

// REGISTER ACCESS
task automatic read_register(string when, string register, logic [APB_ADDR_W-1:0] addr,
                             logic [APB_DATA_W-1:0] expected);
  logic [APB_DATA_W-1:0] value;
  logic error;
  u_apb.transfer(0, addr, '0, 3'b001, value, error);
  check(!error && value == expected, $sformatf(
        "%s: %s reads %h with error %b, expected %h", when, register, value, error, expected));
endtask

task automatic write_register(string when, string register, logic [APB_ADDR_W-1:0] addr,
                              logic [APB_DATA_W-1:0] value);
  logic [APB_DATA_W-1:0] unused;
  logic error;
  u_apb.transfer(1, addr, value, 3'b001, unused, error);
  check(!error, $sformatf("%s: write of %h to %s gave an error response", when, value, register));
endtask

task automatic expect_irq(string when, bit expected);
  check(err_irq == expected, $sformatf("%s: err_irq_o %b, expected %b", when, err_irq, expected));
endtask

// The full uncorrected side of the log, with nothing on the corrected side.
task automatic expect_log(string when, int unsigned ue_count, logic [APB_DATA_W-1:0] status,
                          ue_record_t record, bit irq_enabled = 1);
  read_register(when, "STATUS", REG_STATUS, status);
  read_register(when, "UE_COUNT", REG_UE_COUNT, ue_count);
  read_register(when, "UE_INFO", REG_UE_INFO, {20'h0, 4'(ERR_SRC_LOAD), record.syndrome});
  read_register(when, "UE_ADDR_LO", REG_UE_ADDR_LO, record.paddr[31:0]);
  read_register(when, "UE_ADDR_HI", REG_UE_ADDR_HI, 32'(record.paddr[55:32]));
  read_register(when, "CE_COUNT", REG_CE_COUNT, 0);
  expect_irq(when, irq_enabled && (status & STATUS_IRQ) != 0);
endtask

// TEST
task automatic test_errlog();
  ue_record_t  none = '{8'h0, 0};
  ue_record_t  first;
  ue_record_t  held;
  ue_record_t  next;
  int unsigned count = 0;
  map_sv39();
  commit_width_pct = 100;
  u_apb.irq_allowed = 1;
  watching_loads = 1;
  start_fill_faults();

  // After reset
  read_register("after reset", "ID", REG_ID, ID_VALUE);
  read_register("after reset", "CTRL", REG_CTRL, CTRL_IRQ_EN);
  read_register("after reset", "CE_INFO", REG_CE_INFO, 0);
  read_register("after reset", "CE_ADDR_LO", REG_CE_ADDR_LO, 0);
  read_register("after reset", "CE_ADDR_HI", REG_CE_ADDR_HI, 0);
  expect_log("after reset", 0, 0, none);

  // One faulty word per load, STATUS cleared after each
  ue_load("aligned load", 16, 8, 2, 0, first);
  expect_log("aligned load", ++count, STATUS_UE_VALID | STATUS_IRQ, first);
  write_register("aligned load", "STATUS", REG_STATUS, STATUS_UE_VALID | STATUS_IRQ);
  expect_log("aligned load, STATUS cleared", count, 0, first);

  ue_load("spanning load, second word", 4, 8, 1, 0, next);
  expect_log("spanning load, second word", ++count, STATUS_UE_VALID | STATUS_IRQ, next);
  write_register("spanning load, second word", "STATUS", REG_STATUS, STATUS_UE_VALID | STATUS_IRQ);

  ue_load("spanning load, first word", 4, 8, 0, 0, next);
  expect_log("spanning load, first word", ++count, STATUS_UE_VALID | STATUS_IRQ, next);
  write_register("spanning load, first word", "STATUS", REG_STATUS, STATUS_UE_VALID | STATUS_IRQ);

  // The same across the two beats of a line
  ue_load("load across the beats, second word", 28, 8, 4, 0, next);
  expect_log("load across the beats, second word", ++count, STATUS_UE_VALID | STATUS_IRQ, next);
  write_register("load across the beats, second word", "STATUS", REG_STATUS,
                 STATUS_UE_VALID | STATUS_IRQ);

  ue_load("load across the beats, first word", 28, 8, 3, 0, next);
  expect_log("load across the beats, first word", ++count, STATUS_UE_VALID | STATUS_IRQ, next);
  write_register("load across the beats, first word", "STATUS", REG_STATUS,
                 STATUS_UE_VALID | STATUS_IRQ);
  expect_log("all cleared", count, 0, next);

  // First record held until STATUS.ue_valid is cleared
  ue_load("first of three", 40, 8, 5, 0, held);
  expect_log("first of three", ++count, STATUS_UE_VALID | STATUS_IRQ, held);
  ue_load("second of three", 0, 8, 0, 0, next);
  expect_log("second of three", ++count, STATUS_UE_VALID | STATUS_IRQ, held);
  ue_load("third of three, corrupt beat", 56, 8, 7, 1, next);
  expect_log("third of three, corrupt beat", ++count, STATUS_UE_VALID | STATUS_IRQ, held);
  write_register("record freed", "STATUS", REG_STATUS, STATUS_UE_VALID);
  expect_log("record freed", count, STATUS_IRQ, held);
  ue_load("after the record was freed", 12, 4, 1, 0, next);
  expect_log("after the record was freed", ++count, STATUS_UE_VALID | STATUS_IRQ, next);

  // Interrupt enable and pending bit
  write_register("interrupt disabled", "CTRL", REG_CTRL, 0);
  expect_log("interrupt disabled", count, STATUS_UE_VALID | STATUS_IRQ, next, 0);
  write_register("interrupt enabled", "CTRL", REG_CTRL, CTRL_IRQ_EN);
  expect_log("interrupt enabled", count, STATUS_UE_VALID | STATUS_IRQ, next);
  write_register("pending bit cleared", "STATUS", REG_STATUS, STATUS_IRQ);
  expect_log("pending bit cleared", count, STATUS_UE_VALID, next);

  stop_fill_faults();
  check(faults_delivered == 9, $sformatf("%0d fill faults delivered", faults_delivered));
  drain_and_compare();
endtask

// LOAD EVENT AND FLUSH
// A load reads a cached word with one or two flipped bits and is flushed at a cycle from two before the
// writeback or cancel of its first pass (w) to three after it, on each pipe. The pass's event must be dropped by a
// flush in w or earlier and logged once, with its record, by a later one. The ROB model would fetch the killed
// load again, so the test moves the ROB past it as past a wrong path, and no later pass reads the word.
localparam int FLUSH_FIRST = -2;
localparam int FLUSH_LAST = 3;

task automatic load_event_flush_case(int pipe, bit uncorrectable, int offset);
  string name = $sformatf(
      "%s word, pipe %0d, flush at w%s%0d",
      uncorrectable ? "uncorrectable" : "correctable",
      pipe,
      offset < 0 ? "" : "+",
      offset
  );
  int bytes = 1 << urange(0, 3);
  int word = urange(0, 7);
  int first_bit = urange(0, 71);
  int second_bit = (first_bit + urange(1, 71)) % 72;
  logic [7:0] syndrome;
  longint unsigned va;
  longint unsigned word_pa;
  int way;
  ref_op op;
  longint unsigned issue_at = 0;
  longint unsigned wake_at = 0;
  longint unsigned writeback_at = 0;
  longint unsigned planned = 0;
  longint unsigned flush_at = 0;
  bit logged = offset > 0;

  cached_line(0, va, way);
  word_pa = pa_of(va) + 8 * word;
  clear_log();
  if (uncorrectable) begin
    flip_word(word_pa, way, first_bit, second_bit);
    syndrome = word_syndrome(first_bit, second_bit);
    ue_lines[word_pa>>6] = 0;
  end else begin
    flip_word(word_pa, way, first_bit);
    syndrome = word_syndrome(first_bit);
  end
  op = pinned_load(va + 8 * word + bytes * urange(0, 8 / bytes - 1), bytes, pipe, 1);

  fork
    begin
      // Issue, then the wakeup that names w, then the cycle before the flush. A flush two cycles ahead of w is
      // placed from the issue, because a wakeup in the cycle after a flush may not come.
      for (int n = 0; n < 400 && issue_at == 0; n++) begin
        @(negedge clk);
        if (ld_issue_valid[pipe] && ld_issue_ready[pipe] && u_rob.ld_offer[pipe] != null &&
            u_rob.ld_offer[pipe].op == op)
          issue_at = cycle;
      end
      if (issue_at != 0 && offset <= -2) writeback_at = issue_at + 3;
      else if (issue_at != 0) begin
        for (int n = 0; n < 400 && wake_at == 0; n++) begin
          if (ld_wakeup_valid[pipe] && seq_of_rob(ld_wakeup_rob_idx[pipe]) == op.seq)
            wake_at = cycle;
          else @(negedge clk);
        end
        if (wake_at != 0) writeback_at = wake_at + 2;
      end
      if (writeback_at != 0) planned = writeback_at + longint'(offset);
      if (planned != 0) begin
        while (cycle + 1 < planned) @(negedge clk);
        flush_request_seq = op.seq;
        flush_request = 1;
        @(negedge clk);
        if (flush_valid && seq_of_rob(flush_rob_idx) == op.seq) flush_at = cycle;
        if (u_rob.next_seq == op.seq) u_rob.next_seq = op.seq + 1;
      end
    end
    wait_idle(name);
  join
  flush_request = 0;
  repeat (LOG_SETTLE) @(posedge clk);

  check(planned != 0, $sformatf(
        "%s: issue %0d, wakeup %0d, so no flush was placed", name, issue_at, wake_at));
  check(flush_at == planned, $sformatf(
        "%s: the flush came in cycle %0d, planned for %0d (issue %0d, wakeup %0d)",
        name,
        flush_at,
        planned,
        issue_at,
        wake_at
        ));
  check(!u_rob.committed.exists(op.seq) && !u_rob.trap_cause.exists(op.seq), $sformatf(
        "%s: the load committed or trapped", name));
  read_register(name, "CE_COUNT", REG_CE_COUNT, 32'(logged && !uncorrectable));
  read_register(name, "UE_COUNT", REG_UE_COUNT, 32'(logged && uncorrectable));
  expect_irq(name, logged && uncorrectable);
  if (!logged) read_register(name, "STATUS", REG_STATUS, 0);
  else if (uncorrectable) begin
    read_register(name, "STATUS", REG_STATUS, STATUS_UE_VALID | STATUS_IRQ);
    read_register(name, "UE_INFO", REG_UE_INFO, {20'h0, 4'(ERR_SRC_LOAD), syndrome});
    read_register(name, "UE_ADDR_LO", REG_UE_ADDR_LO, word_pa[31:0]);
    read_register(name, "UE_ADDR_HI", REG_UE_ADDR_HI, 32'(word_pa[55:32]));
  end else begin
    read_register(name, "STATUS", REG_STATUS, STATUS_CE_VALID);
    read_register(name, "CE_INFO", REG_CE_INFO, {20'h0, 4'(ERR_SRC_LOAD), syndrome});
    read_register(name, "CE_ADDR_LO", REG_CE_ADDR_LO, word_pa[31:0]);
    read_register(name, "CE_ADDR_HI", REG_CE_ADDR_HI, 32'(word_pa[55:32]));
  end
  $display("case %s: issue %0d, w %0d, flush %0d, %s", name, issue_at, writeback_at, flush_at,
           logged ? "logged" : "dropped");
endtask

task automatic test_load_event_flush();
  // verilator no_inline_task
  map_sv39();
  u_apb.irq_allowed = 1;
  for (int uncorrectable = 0; uncorrectable < 2; uncorrectable++)
    for (int offset = FLUSH_FIRST; offset <= FLUSH_LAST; offset++)
      for (int pipe = 0; pipe < LD_PIPES; pipe++)
        load_event_flush_case(pipe, uncorrectable != 0, offset);
  drain_and_compare();
endtask
