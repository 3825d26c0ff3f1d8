// SPIKE STREAMS
// Expected outcome of each stream op by program position, from the Spike commit log
typedef struct {
  bit is_load;
  longint unsigned value;
  int cause;
  longint unsigned tval;
} spike_expect_t;

spike_expect_t spike_expect[int];
logic [511:0] spike_final[longint unsigned];  // memory at the end of the Spike run, by line PA
int spike_checked;  // program positions below this have been compared
bit spike_atomic[int];  // program positions of atomics, whose result is compared
bit spike_reserved_lines[longint unsigned];  // lines that an LR or SC reached, kept free of probes
int spike_vstart[int];  // vstart of a vector trap, by program position
int spike_vl[int];  // vl after a vector op that Spike completes
logic [VLEN-1:0] spike_vdata[int][$];  // destination group after a vector load that Spike completes

function automatic lcr_csr_t spike_csr(string line, output bit ok);
  lcr_csr_t value = '0;
  int priv, mprv, mpp, sum, mxr, mode, asid;
  longint unsigned cfg[2];
  longint unsigned address[PMP_NUM];
  ok = $sscanf(
      line,
      "csr %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
      priv,
      mprv,
      mpp,
      sum,
      mxr,
      mode,
      asid,
      cfg[0],
      cfg[1],
      address[0],
      address[1],
      address[2],
      address[3],
      address[4],
      address[5],
      address[6],
      address[7],
      address[8],
      address[9],
      address[10],
      address[11],
      address[12],
      address[13],
      address[14],
      address[15]
  ) == 25;
  value.priv = lcr_priv_e'(priv);
  value.mprv = mprv[0];
  value.mpp = lcr_priv_e'(mpp);
  value.sum = sum[0];
  value.mxr = mxr[0];
  value.satp_mode = lcr_satp_mode_e'(mode);
  value.asid = asid[ASID_W-1:0];
  for (int i = 0; i < PMP_NUM; i++) begin
    value.pmpcfg[i]  = cfg[i/8][8*(i%8)+:8];
    value.pmpaddr[i] = address[i][PMP_ADDR_W-1:0];
  end
  return value;
endfunction

// Compares the committed and trapped ops in program order up to the ROB model's next op, and
// stops the run at the first difference from Spike or after any other failed check.
task automatic spike_compare();
  // verilator no_inline_task
  if (errors > 0) begin
    $display("spike: stopped before stream op %0d after the errors above", spike_checked);
    finish();
  end
  while (spike_checked < program_ops.size()) begin
    int seq = spike_checked;
    ref_op op = program_ops[seq];
    bit trapped = u_rob.trap_cause.exists(seq);
    string text = op.text();
    if (!u_rob.committed.exists(seq) && !trapped) break;
    spike_checked++;
    if (!spike_expect.exists(seq)) continue;
    checks++;
    if (spike_vl.exists(seq)) spike_compare_vector(seq, trapped);
    else if (spike_expect[seq].cause != 0) begin
      if (!trapped)
        fail($sformatf(
             "%s committed, Spike traps with cause %0d tval %h",
             text,
             spike_expect[seq].cause,
             spike_expect[seq].tval
             ));
      else if (u_rob.trap_cause[seq] != spike_expect[seq].cause ||
                 u_rob.trap_tval[seq] != spike_expect[seq].tval)
        fail($sformatf(
             "%s trapped with cause %0d tval %h, Spike with cause %0d tval %h",
             text,
             u_rob.trap_cause[seq],
             u_rob.trap_tval[seq],
             spike_expect[seq].cause,
             spike_expect[seq].tval
             ));
    end else if (trapped) begin
      fail($sformatf(
           "%s trapped with cause %0d tval %h, Spike does not trap",
           text,
           u_rob.trap_cause[seq],
           u_rob.trap_tval[seq]
           ));
    end else if (spike_expect[seq].is_load && u_rob.load_values[seq] != spike_expect[seq].value) begin
      fail($sformatf(
           "%s returned %h, Spike %h", text, u_rob.load_values[seq], spike_expect[seq].value));
    end else if (spike_atomic.exists(seq)) begin
      if (!u_rob.atomic_values.exists(seq)) fail($sformatf("%s committed without a result", text));
      else if (u_rob.atomic_values[seq] != spike_expect[seq].value)
        fail($sformatf(
             "%s returned %h, Spike %h", text, u_rob.atomic_values[seq], spike_expect[seq].value));
    end
    if (errors > 0) begin
      // The reference model checked this op at its commit or trap without an error, so it agrees
      // with the LSU here and it is the model and Spike that disagree.
      $display(
          "spike: first difference from Spike at stream op %0d, where the reference model agrees with the LSU",
          seq);
      finish();
    end
  end
endtask

// A vector op traps where Spike traps, with its cause, tval and vstart, or completes with Spike's vl and,
// for a load, Spike's destination group.
function automatic void spike_compare_vector(int seq, bit trapped);
  ref_vop op;
  void'($cast(op, program_ops[seq]));
  if (spike_expect[seq].cause != 0) begin
    if (!trapped)
      fail($sformatf(
           "%s committed, Spike traps with cause %0d tval %h vstart %0d",
           op.vtext(),
           spike_expect[seq].cause,
           spike_expect[seq].tval,
           spike_vstart[seq]
           ));
    else if (u_rob.trap_cause[seq] != spike_expect[seq].cause ||
               u_rob.trap_tval[seq] != spike_expect[seq].tval || op.trap_vstart != spike_vstart[seq])
      fail($sformatf(
           "%s trapped with cause %0d tval %h vstart %0d, Spike with cause %0d tval %h vstart %0d",
           op.vtext(),
           u_rob.trap_cause[seq],
           u_rob.trap_tval[seq],
           op.trap_vstart,
           spike_expect[seq].cause,
           spike_expect[seq].tval,
           spike_vstart[seq]
           ));
    return;
  end
  if (trapped) begin
    fail($sformatf(
         "%s trapped with cause %0d tval %h vstart %0d, Spike does not trap",
         op.vtext(),
         u_rob.trap_cause[seq],
         u_rob.trap_tval[seq],
         op.trap_vstart
         ));
    return;
  end
  if (u_rob.vec_done_vls[seq] != spike_vl[seq])
    fail($sformatf(
         "%s done with vl %0d, Spike %0d", op.vtext(), u_rob.vec_done_vls[seq], spike_vl[seq]));
  if (op.is_store()) return;
  if (u_rob.vec_values[seq].size() != spike_vdata[seq].size()) begin
    fail($sformatf(
         "%s wrote %0d registers, Spike %0d",
         op.vtext(),
         u_rob.vec_values[seq].size(),
         spike_vdata[seq].size()
         ));
    return;
  end
  for (int r = 0; r < spike_vdata[seq].size(); r++)
  if (u_rob.vec_values[seq][r] !== spike_vdata[seq][r])
    fail($sformatf(
         "%s: register %0d of the group holds %h, Spike %h",
         op.vtext(),
         r,
         u_rob.vec_values[seq][r],
         spike_vdata[seq][r]
         ));
endfunction

task automatic spike_idle(string what);
  // verilator no_inline_task
  wait_idle(what);
  spike_compare();
endtask

// Function of an atomic stream op by its enum name
function automatic bit spike_amo_function(string name, output lcr_amo_e function_out);
  lcr_amo_e candidate;
  function_out = AMO_SWAP;
  candidate = candidate.first();
  for (int i = 0; i < candidate.num(); i++) begin
    if (candidate.name() == name) begin
      function_out = candidate;
      return 1;
    end
    candidate = candidate.next();
  end
  return 0;
endfunction

function automatic bit spike_vmode(string name, output lcr_vmode_e mode_out);
  lcr_vmode_e candidate;
  mode_out  = VMODE_UNIT;
  candidate = candidate.first();
  for (int i = 0; i < candidate.num(); i++) begin
    if (candidate.name() == name) begin
      mode_out = candidate;
      return 1;
    end
    candidate = candidate.next();
  end
  return 0;
endfunction

// Replays a stream file made from a Spike commit log.
task automatic test_spike();
  // verilator no_inline_task
  string path;
  string line;
  string word;
  int fd;
  int line_number = 0;
  int declared = -1;
  int ops = 0;
  bit ended = 0;
  logic [511:0] image;
  longint unsigned pa;
  longint unsigned va;
  longint unsigned value;
  longint unsigned tval;
  int size;
  int unsigned_load;
  int cause;
  int level;
  int fields[4];
  bit ok;
  int last_vload = -1;  // program position of the vector load that vdata lines belong to

  if (!$value$plusargs("stream=%s", path)) begin
    fail("test spike needs +stream=FILE");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open stream %s; make test builds it", path));
    return;
  end
  vmodel = new(model);
  foreach (vmodel.vregs[a])
    for (int b = 0; b < VLENB; b++) vmodel.vregs[a][b] = vreg_byte(u_rob.cmap[a], b);
  mispredict_pct = 8;
  flush_real_pct = 1;
  probe_pct = 3;
  grant_jitter = 16;

  while (!ended && $fgets(
      line, fd
  ) > 0) begin
    line_number++;
    ok = $sscanf(line, "%s", word) == 1;
    case (word)
      "stream": ok = $sscanf(line, "stream %d", declared) == 1;
      // A probe between an LR and its SC makes the SC fail where Spike's succeeds, so the lines that LR
      // and SC reached on Spike, which the stream names ahead of the image, are kept out of the probe list.
      "reserved": begin
        ok = $sscanf(line, "reserved %h", pa) == 1;
        spike_reserved_lines[pa>>6] = 1;
      end
      "image": begin
        ok = $sscanf(line, "image %h %h", pa, image) == 2;
        for (int b = 0; b < 64; b++) begin
          l2_mem.write(pa + b, image[8*b+:8]);
          ref_memory.write(pa + b, image[8*b+:8]);
        end
        if (!spike_reserved_lines.exists(pa >> 6)) probe_lines.push_back(pa >> 6);
      end
      "csr": begin
        lcr_csr_t value_csr = spike_csr(line, ok);
        spike_idle("before a CSR change");
        set_csr(value_csr);
      end
      "pages": begin
        spike_idle("before a page table change");
        pages.leaves.delete();
      end
      "leaf": begin
        ref_leaf_t leaf = '{pte: 0, pte_pa: 0, walk_page_fault: 0, walk_access_fault: 0};
        ok = $sscanf(line, "leaf %h %d %h", va, level, leaf.pte_pa) == 3;
        pages.leaves[pages.key(level, va[47:12])] = leaf;
        u_rob.pte_words[leaf.pte_pa>>3] = 1;
      end
      "op": begin
        string kind;
        ref_op op;
        ok = $sscanf(line, "op %s %h %d %d %h %d %h", kind, va, size, unsigned_load, value, cause,
                     tval) == 7 && (kind == "L" || kind == "S") && size inside {1, 2, 4, 8};
        if (ok && kind == "L") op = load(va, size, unsigned_load[0]);
        else if (ok) op = store(va, size, value);
        if (ok) spike_expect[op.seq] = '{kind == "L", value, cause, tval};
        ops++;
      end
      "atomic": begin
        string kind;
        string name;
        int aq, rl;
        longint unsigned operand;
        lcr_amo_e function_code;
        ref_op op;
        ok = $sscanf(
            line,
            "atomic %s %s %h %d %d %d %h %h %d %h",
            kind,
            name,
            va,
            size,
            aq,
            rl,
            operand,
            value,
            cause,
            tval
        ) == 10 && kind inside {"LR", "SC", "AMO"} && size inside {4, 8} && spike_amo_function(
            name, function_code
        );
        if (ok && kind == "LR") op = lr(va, size, aq[0], rl[0]);
        else if (ok && kind == "SC") op = sc(va, size, operand, aq[0], rl[0]);
        else if (ok) op = amo(function_code, va, size, operand, aq[0], rl[0]);
        if (ok) begin
          spike_expect[op.seq] = '{0, value, cause, tval};
          spike_atomic[op.seq] = 1;
        end
        ops++;
      end
      "fence": begin
        ok = $sscanf(line, "fence %d %d %d %d", fields[0], fields[1], fields[2], fields[3]) == 4;
        void'(fence(4'(fields[0]), 4'(fields[1]), fields[2][0], fields[3][0]));
        ops++;
      end
      "sfence": begin
        ok = $sscanf(line, "sfence %d %d %h %h", fields[0], fields[1], va, value) == 4;
        void'(sfence_vma(fields[0][0], fields[1][0], va, value[15:0]));
        ops++;
      end
      "vreg": begin
        logic [VLEN-1:0] value_vreg;
        ok = $sscanf(line, "vreg %d %h", level, value_vreg) == 2 && level inside {[0 : 31]};
        if (ok) begin
          spike_idle("before a vector register write");
          vpoke(level, value_vreg);
        end
      end
      "vop": begin
        string kind;
        string mode_name;
        int shape[13];
        longint unsigned base;
        longint unsigned stride;
        ref_vop op = new();
        ok = $sscanf(
            line,
            "vop %s %s %d %d %d %d %d %d %d %d %d %d %h %h %d %h %d %d",
            kind,
            mode_name,
            shape[0],
            shape[1],
            shape[2],
            shape[3],
            shape[4],
            shape[5],
            shape[6],
            shape[7],
            shape[8],
            shape[9],
            base,
            stride,
            cause,
            tval,
            shape[10],
            shape[11]
        ) == 18 && kind inside {"L", "S"} && spike_vmode(
            mode_name, op.mode
        );
        if (ok) begin
          op.kind = kind == "S" ? K_VSTORE : K_VLOAD;
          op.eew = shape[0];
          op.sew = shape[1];
          op.lmul = shape[2];
          op.nf = shape[3];
          op.vm = shape[4][0];
          op.ff = shape[5][0];
          op.vl = shape[6];
          op.vstart = shape[7];
          op.vd = shape[8];
          op.vs2 = shape[9];
          op.base = base;
          op.stride = stride;
          op.issue_delay = -1;
          void'(push(op));
          spike_expect[op.seq] = '{kind == "L", 0, cause, tval};
          spike_vstart[op.seq] = shape[10];
          spike_vl[op.seq] = shape[11];
          spike_vdata[op.seq] = {};
          last_vload = (kind == "L" && cause == 0) ? op.seq : -1;
        end
        ops++;
      end
      "vdata": begin
        logic [VLEN-1:0] value_vreg;
        ok = $sscanf(line, "vdata %d %h", level, value_vreg) == 2 && last_vload >= 0;
        // Registers come in group order from the op's vd.
        if (ok) begin
          ref_vop op;
          void'($cast(op, program_ops[last_vload]));
          ok = level == op.vd + spike_vdata[last_vload].size();
        end
        if (ok) spike_vdata[last_vload].push_back(value_vreg);
      end
      "final": begin
        ok = $sscanf(line, "final %h %h", pa, image) == 2;
        spike_final[pa] = image;
      end
      "end": ended = 1;
      default: ok = 0;
    endcase
    if (!ok) begin
      fail($sformatf("%s:%0d: cannot read '%s'", path, line_number, line));
      finish();
    end
  end
  $fclose(fd);
  check(ended, $sformatf("%s has no end line", path));
  check(ops == declared, $sformatf("%s holds %0d ops, its header says %0d", path, ops, declared));
  spike_idle("running the stream");
  mispredict_pct = 0;
  flush_real_pct = 0;
  check(spike_checked == program_ops.size(), $sformatf(
        "%0d of %0d stream ops compared", spike_checked, program_ops.size()));
  $display("spike: %0d ops, %0d compared with Spike, %0d traps", ops, spike_expect.size(),
           u_rob.trap_cause.size());
  if (spike_vl.size() > 0) begin
    $display("spike: %0d vector ops, %0d vector loads compared register by register",
             spike_vl.size(), u_rob.vec_values.size());
    vec_report();
  end
  drain_and_compare();
  spike_compare_memory();
endtask

// After the drain every line that the program touched must hold what Spike left in it.
task automatic spike_compare_memory();
  // verilator no_inline_task
  int differ = 0;
  check(spike_final.size() > 0, "the stream holds no final memory");
  foreach (spike_final[pa]) begin
    for (int b = 0; b < 64; b++) begin
      checks++;
      if (l2_mem.read(pa + b) != spike_final[pa][8*b+:8]) begin
        differ++;
        fail_quiet($sformatf(
                   "final memory at %h holds %h, Spike %h",
                   pa + b,
                   l2_mem.read(
                       pa + b
                   ),
                   spike_final[pa][8*b+:8]
                   ));
      end
    end
  end
  $display("spike: final memory of %0d lines compared with Spike, %0d bytes differ",
           spike_final.size(), differ);
endtask
