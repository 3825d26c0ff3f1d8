// Unit testbench of the PMP decode and access check against a byte-wise reference model.
module tb_lcr_pmp;
  import lcr_pkg::*;

  localparam int unsigned CONFIGS = 600;
  localparam int unsigned ACCESSES = 160;
  localparam longint unsigned WORD_MASK = (64'd1 << PMP_ADDR_W) - 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  lcr_csr_t     csr;
  lcr_pmp_cfg_t cfg;
  pa_t          paddr;
  lcr_size_e    size;
  lcr_acc_e     acc;
  logic         fault;

  lcr_pmp_cfg u_cfg (
      .clk_i (clk),
      .rst_ni(rst_n),
      .csr_i (csr),
      .cfg_o (cfg)
  );

  lcr_pmp u_pmp (
      .paddr_i(paddr),
      .size_i (size),
      .acc_i  (acc),
      .cfg_i  (cfg),
      .fault_o(fault)
  );

  // REFERENCE MODEL
  // Each byte of the access is matched against each entry on its own, as the privileged
  // architecture states it, with no use of lines or end words.
  function automatic int unsigned trailing_ones(longint unsigned value);
    int unsigned count;
    count = 0;
    while (count < PMP_ADDR_W && value[count]) begin
      count++;
    end
    return count;
  endfunction

  function automatic bit entry_matches(lcr_csr_t state, int unsigned entry, longint unsigned word);
    lcr_pmp_mode_e mode;
    longint unsigned addr;
    longint unsigned lower;
    longint unsigned keep;
    int unsigned ones;
    mode = lcr_pmp_mode_e'(state.pmpcfg[entry][PMPCFG_A_LO+:2]);
    addr = 64'(state.pmpaddr[entry]);
    case (mode)
      PMP_TOR: begin
        lower = (entry == 0) ? 64'd0 : 64'(state.pmpaddr[entry-1]);
        return word >= lower && word < addr;
      end
      PMP_NA4: return word == addr;
      PMP_NAPOT: begin
        ones = trailing_ones(addr);
        if (ones >= PMP_ADDR_W - 1) begin
          return 1'b1;
        end
        keep = WORD_MASK & ~((64'd1 << (ones + 1)) - 1);
        return (word & keep) == (addr & keep);
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit model_fault(lcr_csr_t state, longint unsigned byte_addr,
                                     int unsigned bytes, lcr_acc_e kind);
    lcr_priv_e priv;
    logic [7:0] bits;
    bit any;
    bit all;
    bit matched;
    priv = data_priv(state);
    for (int unsigned entry = 0; entry < PMP_NUM; entry++) begin
      any = 1'b0;
      all = 1'b1;
      for (int unsigned index = 0; index < bytes; index++) begin
        matched = entry_matches(state, entry, (byte_addr + index) >> 2);
        any |= matched;
        all &= matched;
      end
      if (any) begin
        bits = state.pmpcfg[entry];
        if (!all) begin
          return 1'b1;
        end
        if (priv == PRIV_M && !bits[PMPCFG_L]) begin
          return 1'b0;
        end
        case (kind)
          ACC_STORE: return !bits[PMPCFG_W];
          ACC_AMO:   return !(bits[PMPCFG_R] && bits[PMPCFG_W]);
          default:   return !bits[PMPCFG_R];
        endcase
      end
    end
    return priv != PRIV_M;
  endfunction

  // STIMULUS
  // Entries cluster around one word address, so that they overlap, meet and cross, and the
  // accesses land on and around their boundaries.
  longint unsigned center;

  function automatic longint unsigned near_center();
    longint unsigned delta;
    delta = 64'($urandom_range(0, 256));
    return (center + delta - 64'd128) & WORD_MASK;
  endfunction

  function automatic lcr_csr_t random_csr();
    lcr_csr_t state;
    int unsigned pick;
    int unsigned size_log;
    longint unsigned addr;
    state = '0;
    pick = $urandom_range(0, 2);
    state.priv = (pick == 0) ? PRIV_U : (pick == 1) ? PRIV_S : PRIV_M;
    state.mprv = $urandom_range(0, 3) == 0;
    pick = $urandom_range(0, 2);
    state.mpp = (pick == 0) ? PRIV_U : (pick == 1) ? PRIV_S : PRIV_M;
    center = {$urandom(), $urandom()} & WORD_MASK;
    if ($urandom_range(0, 7) == 0) begin
      center = 64'($urandom_range(0, 300));  // near address zero
    end
    for (int unsigned entry = 0; entry < PMP_NUM; entry++) begin
      state.pmpcfg[entry][PMPCFG_R] = $urandom_range(0, 1);
      state.pmpcfg[entry][PMPCFG_W] = $urandom_range(0, 1);
      state.pmpcfg[entry][PMPCFG_X] = $urandom_range(0, 1);
      state.pmpcfg[entry][PMPCFG_L] = $urandom_range(0, 3) == 0;
      pick = $urandom_range(0, 9);
      if (pick < 3) begin
        state.pmpcfg[entry][PMPCFG_A_LO+:2] = PMP_OFF;
        addr = near_center();
      end else if (pick < 6) begin
        state.pmpcfg[entry][PMPCFG_A_LO+:2] = PMP_TOR;
        addr = near_center();
      end else if (pick < 7) begin
        state.pmpcfg[entry][PMPCFG_A_LO+:2] = PMP_NA4;
        addr = near_center();
      end else begin
        state.pmpcfg[entry][PMPCFG_A_LO+:2] = PMP_NAPOT;
        size_log = ($urandom_range(0, 15) == 0) ? $urandom_range(0, PMP_ADDR_W) :
            $urandom_range(0, 7);
        addr = near_center();
        if (size_log >= PMP_ADDR_W) begin
          addr = WORD_MASK;
        end else begin
          addr = (addr & ~((64'd1 << (size_log + 1)) - 1)) | ((64'd1 << size_log) - 1);
        end
      end
      // A TOR entry just above, on or just below the one beneath it
      if (entry > 0 && pick >= 3 && pick < 6 && $urandom_range(0, 2) == 0) begin
        addr = (64'(state.pmpaddr[entry-1]) + 64'($urandom_range(0, 6)) - 64'd3) & WORD_MASK;
      end
      state.pmpaddr[entry] = PMP_ADDR_W'(addr);
    end
    return state;
  endfunction

  // CHECKS
  int unsigned checks;
  int unsigned errors;
  int unsigned faults_seen;
  int unsigned passes_seen;
  int unsigned partial_seen;
  int unsigned machine_unmatched;

  function automatic bit partial_match(lcr_csr_t state, longint unsigned byte_addr,
                                       int unsigned bytes);
    bit any;
    bit all;
    bit matched;
    for (int unsigned entry = 0; entry < PMP_NUM; entry++) begin
      any = 1'b0;
      all = 1'b1;
      for (int unsigned index = 0; index < bytes; index++) begin
        matched = entry_matches(state, entry, (byte_addr + index) >> 2);
        any |= matched;
        all &= matched;
      end
      if (any) begin
        return !all;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_access(longint unsigned byte_addr, lcr_size_e access_size, lcr_acc_e kind);
    bit expected;
    int unsigned bytes;
    bytes = 1 << access_size;
    paddr = PA_W'(byte_addr);
    size  = access_size;
    acc   = kind;
    #1;
    expected = model_fault(csr, byte_addr, bytes, kind);
    checks++;
    if (fault !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH pa=%h size=%0d acc=%0d priv=%0d fault=%b expected=%b", byte_addr, bytes,
                 kind, data_priv(csr), fault, expected);
      end
    end
    if (expected) begin
      faults_seen++;
    end else begin
      passes_seen++;
    end
    if (partial_match(csr, byte_addr, bytes)) begin
      partial_seen++;
    end
  endtask

  // An access never leaves its line, as in the pipes.
  function automatic longint unsigned place_in_line(longint unsigned byte_addr, int unsigned bytes);
    longint unsigned offset;
    offset = byte_addr % LINE_BYTES;
    if (offset + bytes > LINE_BYTES) begin
      return byte_addr - (offset + bytes - LINE_BYTES);
    end
    return byte_addr;
  endfunction

  initial begin
    lcr_size_e access_size;
    lcr_acc_e kind;
    longint unsigned byte_addr;
    int unsigned entry;
    checks = 0;
    errors = 0;
    faults_seen = 0;
    passes_seen = 0;
    partial_seen = 0;
    machine_unmatched = 0;
    csr = '0;
    paddr = '0;
    size = SIZE_B;
    acc = ACC_LOAD;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned config_index = 0; config_index < CONFIGS; config_index++) begin
      @(negedge clk);
      csr = random_csr();
      @(posedge clk);
      @(negedge clk);
      for (int unsigned access_index = 0; access_index < ACCESSES; access_index++) begin
        access_size = lcr_size_e'($urandom_range(0, 3));
        kind = ($urandom_range(0, 2) == 0) ?
            ACC_STORE : ($urandom_range(0, 1) ? ACC_AMO : ACC_LOAD);
        entry = $urandom_range(0, PMP_NUM - 1);
        if ($urandom_range(0, 3) == 0) begin
          byte_addr = (near_center() << 2) + 64'($urandom_range(0, 3));
        end else begin
          // On or beside an entry's own address, where the boundaries are
          byte_addr = ((64'(csr.pmpaddr[entry]) << 2) + 64'($urandom_range(0, 24)) - 64'd12) &
              ((64'd1 << PA_W) - 1);
        end
        byte_addr = place_in_line(byte_addr, 1 << access_size);
        check_access(byte_addr, access_size, kind);
      end
      if (data_priv(csr) == PRIV_M) begin
        machine_unmatched++;
      end
    end

    $display("pmp: %0d checks, %0d faults, %0d passes, %0d partial matches, %0d M-mode configs",
             checks, faults_seen, passes_seen, partial_seen, machine_unmatched);
    if (errors == 0 && faults_seen > checks / 20 && passes_seen > checks / 20 && partial_seen > 100 &&
        machine_unmatched > 20) begin
      $display("TEST PASSED %0d checks", checks);
    end else begin
      $display("TEST FAILED %0d mismatches of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
