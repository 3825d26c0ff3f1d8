// ERROR LOG PORT WITH BACK-TO-BACK TRANSFERS
// The APB requester runs bursts with no idle cycle between transfers while loads read words with stuck bits,
// so corrected and uncorrected events reach the log between and during the transfers. A model of the register
// map, fed by the late cancels of those loads, predicts every response at the port.
localparam int APB_ERROR_WORDS = 6;
localparam int APB_EVENT_DELAY = 4;  // late cancel to the first access phase that sees its event
localparam int APB_BATCHES = 360;
localparam logic [APB_ADDR_W-1:0] APB_UNMAPPED[10] = '{
    12'h02c,
    12'h030,
    12'h001,
    12'h006,
    12'h00b,
    12'h03c,
    12'h100,
    12'h800,
    12'hffc,
    12'hfff
};
localparam logic [APB_ADDR_W-1:0] APB_REGISTERS[11] = '{
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_CE_COUNT,
    REG_UE_COUNT,
    REG_CE_INFO,
    REG_CE_ADDR_LO,
    REG_CE_ADDR_HI,
    REG_UE_INFO,
    REG_UE_ADDR_LO,
    REG_UE_ADDR_HI
};

typedef struct {
  longint unsigned va;  // of the 8-byte word
  longint unsigned pa;
  bit uncorrectable;
  logic [7:0] syndrome;
  int ram;
} apb_error_word_t;

typedef struct {
  bit uncorrectable;
  longint unsigned pa;
  logic [7:0] syndrome;
} apb_event_t;

apb_error_word_t apb_words[$];
int apb_word_of_seq[int];  // error word that a load reads, by program position
apb_event_t apb_due[longint unsigned][$];  // events by the first cycle whose access phase sees them
longint unsigned apb_kill_cycle[int unsigned];  // cycle of the flush that killed a ROB entry, by dispatch
bit apb_watch = 0;

// REGISTER MAP MODEL
logic [31:0] regmap_ce_count = 0;
logic [31:0] regmap_ue_count = 0;
bit regmap_ce_valid = 0;
bit regmap_ue_valid = 0;
bit regmap_irq_pending = 0;
bit regmap_irq_enable = 1;
logic [31:0] regmap_ce_info = 0;
logic [31:0] regmap_ce_low = 0;
logic [31:0] regmap_ce_high = 0;
logic [31:0] regmap_ue_info = 0;
logic [31:0] regmap_ue_low = 0;
logic [31:0] regmap_ue_high = 0;
bit regmap_write_due = 0;  // a good write ended its access phase at the last edge
apb_request_t regmap_write;

// Statistics
int unsigned apb_reads_ok[logic [APB_ADDR_W-1:0]];
int unsigned apb_writes_ok[logic [APB_ADDR_W-1:0]];
int unsigned apb_write_then_read[logic [APB_ADDR_W-1:0]];
int unsigned apb_read_only_writes;
int unsigned apb_unprivileged;
int unsigned apb_unmapped;
int unsigned apb_strobe_off;  // CTRL or STATUS writes without pstrb[0], which change nothing
int unsigned apb_strobe_on;
int unsigned apb_setup_after_access;
int unsigned apb_events_ce;
int unsigned apb_events_ue;
int unsigned apb_events_dropped;
int unsigned apb_edges_write_and_event;
int unsigned apb_same_cycle_events;
int unsigned apb_changed_reads;  // a read that differs from the last read of its register
logic [31:0] apb_last_read[logic [APB_ADDR_W-1:0]];
apb_request_t apb_last_access;
longint unsigned apb_last_access_cycle = 0;

function automatic bit regmap_mapped(logic [APB_ADDR_W-1:0] addr);
  foreach (APB_REGISTERS[i]) if (APB_REGISTERS[i] == addr) return 1;
  return 0;
endfunction

function automatic bit regmap_read_only(logic [APB_ADDR_W-1:0] addr);
  return addr inside {REG_ID, REG_CE_INFO, REG_CE_ADDR_LO, REG_CE_ADDR_HI, REG_UE_INFO, REG_UE_ADDR_LO,
                      REG_UE_ADDR_HI};
endfunction

function automatic bit regmap_error(apb_request_t request);
  return !request.prot[0] || !regmap_mapped(request.addr) ||
      (request.write && regmap_read_only(request.addr));
endfunction

function automatic logic [31:0] regmap_read(logic [APB_ADDR_W-1:0] addr);
  case (addr)
    REG_ID: return ID_VALUE;
    REG_CTRL: return {31'h0, regmap_irq_enable};
    REG_STATUS: return {29'h0, regmap_irq_pending, regmap_ue_valid, regmap_ce_valid};
    REG_CE_COUNT: return regmap_ce_count;
    REG_UE_COUNT: return regmap_ue_count;
    REG_CE_INFO: return regmap_ce_info;
    REG_CE_ADDR_LO: return regmap_ce_low;
    REG_CE_ADDR_HI: return regmap_ce_high;
    REG_UE_INFO: return regmap_ue_info;
    REG_UE_ADDR_LO: return regmap_ue_low;
    REG_UE_ADDR_HI: return regmap_ue_high;
    default: return 0;
  endcase
endfunction

function automatic void regmap_apply_write(apb_request_t request);
  case (request.addr)
    REG_CTRL: if (request.strb[0]) regmap_irq_enable = request.wdata[0];
    REG_STATUS:
    if (request.strb[0]) begin
      if (request.wdata[0]) regmap_ce_valid = 0;
      if (request.wdata[1]) regmap_ue_valid = 0;
      if (request.wdata[2]) regmap_irq_pending = 0;
    end
    REG_CE_COUNT: regmap_ce_count = 0;
    REG_UE_COUNT: regmap_ue_count = 0;
    default: ;
  endcase
endfunction

function automatic logic [31:0] saturated_add(logic [31:0] count, int unsigned events);
  longint unsigned sum = longint'(count) + events;
  return (sum > 32'hffff_ffff) ? 32'hffff_ffff : 32'(sum);
endfunction

// Events of one edge, pipe 0 first, after the write of that edge
function automatic void regmap_apply_events(apb_event_t events[$]);
  int unsigned ce = 0;
  int unsigned ue = 0;
  foreach (events[i]) begin
    apb_event_t event_now = events[i];
    logic [31:0] info = {20'h0, 4'(ERR_SRC_LOAD), event_now.syndrome};
    if (event_now.uncorrectable) begin
      ue++;
      if (!regmap_ue_valid) begin
        regmap_ue_valid = 1;
        regmap_ue_info  = info;
        regmap_ue_low   = event_now.pa[31:0];
        regmap_ue_high  = 32'(event_now.pa[55:32]);
      end
    end else begin
      ce++;
      if (!regmap_ce_valid) begin
        regmap_ce_valid = 1;
        regmap_ce_info  = info;
        regmap_ce_low   = event_now.pa[31:0];
        regmap_ce_high  = 32'(event_now.pa[55:32]);
      end
    end
  end
  regmap_ce_count = saturated_add(regmap_ce_count, ce);
  regmap_ue_count = saturated_add(regmap_ue_count, ue);
  if (ue > 0) regmap_irq_pending = 1;
endfunction

// A load event is dropped when a flush that kills the load comes in the cycle of its writeback or earlier.
function automatic void apb_late_cancel(int pipe);
  rob_idx_t idx = ld_late_cancel_rob_idx[pipe];
  longint unsigned writeback = cycle - 1;
  int seq;
  apb_event_t event_now;
  if (u_rob.rob[idx] == null) begin
    fail($sformatf("pipe %0d: late cancel of ROB %0d, which holds no operation", pipe, idx));
    return;
  end
  if (u_rob.rob[idx].killed && apb_kill_cycle.exists(
          u_rob.rob[idx].inst
      ) && apb_kill_cycle[u_rob.rob[idx].inst] <= writeback) begin
    apb_events_dropped++;
    return;
  end
  seq = seq_of_rob(idx);
  if (!apb_word_of_seq.exists(seq)) begin
    fail($sformatf(
         "pipe %0d: late cancel of ROB %0d (program op %0d), which reads no word in error",
         pipe,
         idx,
         seq
         ));
    return;
  end
  event_now.uncorrectable = apb_words[apb_word_of_seq[seq]].uncorrectable;
  event_now.pa = apb_words[apb_word_of_seq[seq]].pa;
  event_now.syndrome = apb_words[apb_word_of_seq[seq]].syndrome;
  apb_due[cycle+APB_EVENT_DELAY].push_back(event_now);
  if (event_now.uncorrectable) apb_events_ue++;
  else apb_events_ce++;
endfunction

function automatic apb_request_t port_request();
  apb_request_t request;
  request.write = pwrite;
  request.addr  = paddr;
  request.wdata = pwdata;
  request.strb  = pstrb;
  request.prot  = pprot;
  return request;
endfunction

// Responses of one access phase against the model
function automatic void apb_check_access();
  apb_request_t request = port_request();
  bit error = regmap_error(request);
  logic [31:0] expected = (error || request.write) ? 32'h0 : regmap_read(request.addr);
  check(pready, $sformatf("APB access phase at %h without pready", request.addr));
  check(prdata == expected && pslverr == error, $sformatf(
        "APB %s of %h strb %b prot %b: data %h error %b, expected %h error %b",
        request.write ? "write" : "read",
        request.addr,
        request.strb,
        request.prot,
        prdata,
        pslverr,
        expected,
        error
        ));
  if (!request.prot[0]) apb_unprivileged++;
  else if (!regmap_mapped(request.addr)) apb_unmapped++;
  else if (request.write && regmap_read_only(request.addr)) apb_read_only_writes++;
  if (error) return;
  if (request.write) begin
    apb_writes_ok[request.addr] = apb_writes_ok.exists(request.addr) ?
        apb_writes_ok[request.addr] + 1 : 1;
    if (request.addr inside {REG_CTRL, REG_STATUS}) begin
      if (request.strb[0]) apb_strobe_on++;
      else apb_strobe_off++;
    end
    regmap_write_due = 1;
    regmap_write = request;
  end else begin
    apb_reads_ok[request.addr] = apb_reads_ok.exists(request.addr) ?
        apb_reads_ok[request.addr] + 1 : 1;
    if (apb_last_read.exists(request.addr) && apb_last_read[request.addr] != expected)
      apb_changed_reads++;
    apb_last_read[request.addr] = expected;
    if (apb_last_access_cycle + 2 == cycle && apb_last_access.write &&
        apb_last_access.addr == request.addr && !regmap_error(
            apb_last_access
        ))
      apb_write_then_read[request.addr] = apb_write_then_read.exists(
          request.addr
      ) ? apb_write_then_read[request.addr] + 1 : 1;
  end
endfunction

// Port and model, between edges
always @(negedge clk) begin
  if (rst_n && apb_watch) begin
    automatic bit wrote = regmap_write_due;
    // Edge that opened this cycle: the write that ended there first, then the events due now
    if (regmap_write_due) regmap_apply_write(regmap_write);
    regmap_write_due = 0;
    if (apb_due.exists(cycle)) begin
      if (wrote) apb_edges_write_and_event++;
      if (apb_due[cycle].size() > 1) apb_same_cycle_events++;
      regmap_apply_events(apb_due[cycle]);
      apb_due.delete(cycle);
    end

    // Flushes first, so that a late cancel of this cycle sees the kill of this cycle
    if (flush_valid)
      for (int i = 0; i < 256; i++)
      if (u_rob.rob[i] != null && u_rob.rob[i].killed && !apb_kill_cycle.exists(u_rob.rob[i].inst))
        apb_kill_cycle[u_rob.rob[i].inst] = cycle;
    for (int p = 0; p < LD_PIPES; p++) if (ld_late_cancel_valid[p]) apb_late_cancel(p);

    if (psel && penable) begin
      apb_check_access();
      apb_last_access = port_request();
      apb_last_access_cycle = cycle;
    end else begin
      check(prdata == 0, $sformatf("prdata_o %h outside an access phase", prdata));
      if (psel && apb_last_access_cycle + 1 == cycle) apb_setup_after_access++;
    end
    check(err_irq == (regmap_irq_pending && regmap_irq_enable), $sformatf(
          "err_irq_o %b, STATUS.bit2 %b and CTRL.bit0 %b",
          err_irq,
          regmap_irq_pending,
          regmap_irq_enable
          ));
  end
end

// REQUESTS
function automatic logic [APB_ADDR_W-1:0] apb_any_register();
  return APB_REGISTERS[urange(0, 10)];
endfunction

function automatic logic [APB_ADDR_W-1:0] apb_writable_register();
  logic [APB_ADDR_W-1:0] writable[4] = '{REG_CTRL, REG_STATUS, REG_CE_COUNT, REG_UE_COUNT};
  return writable[urange(0, 3)];
endfunction

function automatic apb_request_t apb_read(logic [APB_ADDR_W-1:0] addr, logic [2:0] prot = 3'b001);
  apb_request_t request;
  request.write = 0;
  request.addr  = addr;
  request.wdata = $urandom;
  request.strb  = '0;
  request.prot  = prot | 3'(urange(0, 3) << 1);
  return request;
endfunction

// Written values lean to the bits that act, and every pstrb pattern comes up.
function automatic apb_request_t apb_write(logic [APB_ADDR_W-1:0] addr, logic [2:0] prot = 3'b001);
  apb_request_t request;
  request.write = 1;
  request.addr  = addr;
  request.wdata = chance(50) ? 32'(urange(0, 7)) : $urandom;
  if (addr == REG_STATUS && chance(30)) request.wdata = 32'h7;
  request.strb = chance(60) ? 4'hf : 4'($urandom);
  request.prot = prot | 3'(urange(0, 3) << 1);
  return request;
endfunction

function automatic void apb_add(ref apb_request_t requests[$]);
  int pick = urange(0, 99);
  if (pick < 36) requests.push_back(apb_read(apb_any_register()));
  else if (pick < 54) requests.push_back(apb_write(apb_writable_register()));
  else if (pick < 72) begin
    logic [APB_ADDR_W-1:0] addr = apb_writable_register();
    requests.push_back(apb_write(addr));
    requests.push_back(apb_read(addr));
  end else if (pick < 80)
    requests.push_back(chance(50) ? apb_read(apb_any_register(), 3'b000) : apb_write(
                       apb_any_register(), 3'b000));
  else if (pick < 88)
    requests.push_back(chance(50) ? apb_read(APB_UNMAPPED[urange(0, 9)]) : apb_write(
                       APB_UNMAPPED[urange(0, 9)]));
  else if (pick < 94) begin
    logic [APB_ADDR_W-1:0] read_only[7] = '{
        REG_ID,
        REG_CE_INFO,
        REG_CE_ADDR_LO,
        REG_CE_ADDR_HI,
        REG_UE_INFO,
        REG_UE_ADDR_LO,
        REG_UE_ADDR_HI
    };
    requests.push_back(apb_write(read_only[urange(0, 6)]));
  end else begin
    // The records and counts read back to back
    requests.push_back(apb_read(REG_STATUS));
    requests.push_back(apb_read(REG_CE_COUNT));
    requests.push_back(apb_read(REG_UE_COUNT));
    requests.push_back(apb_read(REG_CE_INFO));
    requests.push_back(apb_read(REG_UE_INFO));
    requests.push_back(apb_read(REG_UE_ADDR_LO));
  end
endfunction

bit apb_driving = 0;

task automatic apb_drive();
  while (apb_driving) begin
    apb_request_t requests[$];
    int length = urange(4, 40);
    while (requests.size() < length) apb_add(requests);
    u_apb.burst(requests);
    if (chance(20)) repeat (urange(1, 3)) @(posedge clk);
  end
endtask

// ERROR WORDS
// Each word sits alone in its data RAM, in a set that no other traffic of the test uses, so the stuck bits
// meet only its own loads.
task automatic apb_error_words();
  int sets [APB_ERROR_WORDS] = '{8, 9, 10, 11, 12, 13};
  int words[APB_ERROR_WORDS] = '{0, 1, 2, 3, 5, 6};
  foreach (sets[i]) begin
    apb_error_word_t word;
    longint unsigned line_va = fresh_in_set(sets[i]);
    int way;
    logic [WORD_CW_W-1:0] code;
    int first = urange(0, WORD_CW_W - 1);
    int second = (first + urange(1, WORD_CW_W - 1)) % WORD_CW_W;
    logic [TAG_ROW_W-1:0] mask = TAG_ROW_W'(1) << first;
    own_line(line_va, 0);
    find_way(line_pa(line_va), way);
    word.va = line_va + 8 * words[i];
    word.pa = pa_of(word.va);
    word.uncorrectable = i % 3 == 2;
    word.ram = data_ram_of(word.pa);
    read_word(word.pa, way, code);
    if (word.uncorrectable) begin
      mask |= TAG_ROW_W'(1) << second;
      word.syndrome = word_syndrome(first, second);
      ue_lines[line_pa(line_va)] = 0;
    end else word.syndrome = word_syndrome(first);
    u_ram_access.stick_data(word.ram, data_row_of(word.pa, way), mask, ~TAG_ROW_W'(code));
    foreach (apb_words[k])
    check(apb_words[k].ram != word.ram, $sformatf(
          "error words %0d and %0d share RAM %0d", k, i, word.ram));
    apb_words.push_back(word);
  end
endtask

function automatic void apb_error_load(int word, int pipe = -1, int delay = -1);
  int bytes = 1 << urange(0, 3);
  longint unsigned va = apb_words[word].va + bytes * urange(0, 8 / bytes - 1);
  ref_op op = (pipe < 0) ? load(
      va, bytes, chance(20) && bytes < 8, delay, 0
  ) : pinned_load(
      va, bytes, pipe, delay
  );
  apb_word_of_seq[op.seq] = word;
endfunction

// TEST
task automatic test_errlog_back_to_back();
  // verilator no_inline_task
  int unsigned checks_before;
  map_sv39();
  u_apb.irq_allowed = 1;
  hold_loads_for_stores = 1;
  apb_watch = 1;
  apb_error_words();
  wait_idle("bringing the error lines in");

  flush_real_pct = 1;
  apb_driving = 1;
  fork
    apb_drive();
    begin
      for (int batch = 0; batch < APB_BATCHES; batch++) begin
        random_ops(urange(0, 8), 55, 2);
        case (urange(
            0, 5
        ))
          0: begin
            // Both pipes in one cycle, so the record takes pipe 0's event
            int delay = urange(2, 6);
            int first = urange(0, APB_ERROR_WORDS - 1);
            apb_error_load(first, 0, delay);
            apb_error_load((first + urange(1, APB_ERROR_WORDS - 1)) % APB_ERROR_WORDS, 1, delay);
          end
          1: begin
            apb_error_load(urange(0, APB_ERROR_WORDS - 1), -1, 1);
            apb_error_load(urange(0, APB_ERROR_WORDS - 1), -1, 16);
          end
          default: apb_error_load(urange(0, APB_ERROR_WORDS - 1));
        endcase
        if (chance(30)) random_ops(urange(1, 4), 70, 0);
        wait_idle($sformatf("error log traffic, batch %0d", batch));
      end
      flush_real_pct = 0;
      repeat (20) @(posedge clk);
      apb_driving = 0;
    end
  join

  // Everything read once more after the last event
  repeat (12) @(posedge clk);
  begin
    apb_request_t requests[$];
    foreach (APB_REGISTERS[i]) requests.push_back(apb_read(APB_REGISTERS[i]));
    u_apb.burst(requests);
  end
  @(negedge clk);
  apb_watch = 0;
  foreach (apb_words[i]) u_ram_access.release_data(apb_words[i].ram);

  $display(
      "apb: %0d transfers, %0d back to back, %0d setups right after an access; errors: %0d unprivileged, %0d unmapped, %0d read-only writes",
      u_apb.transfers, u_apb.back_to_back, apb_setup_after_access, apb_unprivileged, apb_unmapped,
      apb_read_only_writes);
  $display(
      "apb: events %0d corrected, %0d uncorrected, %0d dropped by flushes, %0d edges with two, %0d edges with a write and an event, %0d reads that differ from the last read of their register",
      apb_events_ce, apb_events_ue, apb_events_dropped, apb_same_cycle_events,
      apb_edges_write_and_event, apb_changed_reads);
  foreach (APB_REGISTERS[i]) begin
    logic [APB_ADDR_W-1:0] addr = APB_REGISTERS[i];
    int unsigned reads = apb_reads_ok.exists(addr) ? apb_reads_ok[addr] : 0;
    int unsigned writes = apb_writes_ok.exists(addr) ? apb_writes_ok[addr] : 0;
    int unsigned pairs = apb_write_then_read.exists(addr) ? apb_write_then_read[addr] : 0;
    $display("apb: register %h read %0d, written %0d, read right after a write %0d", addr, reads,
             writes, pairs);
    check(reads >= 20, $sformatf("register %h read only %0d times", addr, reads));
    if (!regmap_read_only(addr)) begin
      check(writes >= 20, $sformatf("register %h written only %0d times", addr, writes));
      check(pairs >= 10, $sformatf(
            "register %h read right after its write only %0d times", addr, pairs));
    end
  end
  check(u_apb.back_to_back >= 3000, $sformatf("only %0d back-to-back transfers", u_apb.back_to_back
        ));
  check(apb_setup_after_access >= 3000, $sformatf(
        "only %0d setup phases right after an access phase", apb_setup_after_access));
  check(apb_unprivileged >= 50 && apb_unmapped >= 50 && apb_read_only_writes >= 50, $sformatf(
        "error responses: %0d unprivileged, %0d unmapped, %0d read-only writes",
        apb_unprivileged,
        apb_unmapped,
        apb_read_only_writes
        ));
  check(apb_strobe_off >= 20 && apb_strobe_on >= 20, $sformatf(
        "CTRL and STATUS writes: %0d without pstrb[0], %0d with it", apb_strobe_off, apb_strobe_on
        ));
  check(apb_events_ce >= 100 && apb_events_ue >= 40, $sformatf(
        "events: %0d corrected, %0d uncorrected", apb_events_ce, apb_events_ue));
  check(apb_changed_reads >= 100, $sformatf(
        "only %0d reads differ from the last read of their register", apb_changed_reads));
  check(apb_same_cycle_events > 0, "no two events reached the log on one edge");
  hold_loads_for_stores = 0;
  drain_and_compare();
endtask
