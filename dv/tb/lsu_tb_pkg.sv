// State shared by the top-level testbench and its bus-functional models.
package lsu_tb_pkg;
  import lcr_pkg::*;
  import lcr_ref_pkg::*;

  // RESULTS
  int unsigned checks;
  int unsigned errors;
  longint unsigned cycle;
  string test_name = "smoke";

  // Only the first failures are printed, so a broken port does not bury the rest.
  localparam int unsigned PRINTED_ERRORS = 40;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail_quiet(what);
  endfunction

  function automatic void fail(string what);
    checks++;
    fail_quiet(what);
  endfunction

  function automatic void fail_quiet(string what);
    errors++;
    if (errors <= PRINTED_ERRORS) $error("[cycle %0d] %s", cycle, what);
  endfunction

  // Checks of the write order of bytes that other harts write. With ignore_ordrep the ROB model drops
  // every ordering replay, a planted testbench fault that lets loads commit stale values, and a test then
  // counts the failures of these checks instead of failing on them.
  bit ignore_ordrep = 0;
  int unsigned order_catches;

  function automatic void order_check(bit ok, string what);
    if (!ignore_ordrep) begin
      check(ok, what);
      return;
    end
    checks++;
    if (ok) return;
    order_catches++;
    $display("[cycle %0d] order check caught: %s", cycle, what);
  endfunction

  // KNOBS
  bit hold_loads_for_stores = 0;  // a load issues only after older overlapping store addresses
  int ordrep_delay_min = 1;  // cycles from an ordering replay report to the ROB's flush
  int ordrep_delay_max = 4;
  int issue_gap_pct = 20;  // chance that a port idles in a cycle
  int issue_delay_max = 12;  // operand delay after dispatch
  int mispredict_pct = 0;  // chance per dispatch group to start a wrong path
  int flush_real_pct = 0;  // chance per cycle of a flush of real ops
  int commit_width_pct = 80;  // chance to take each further commit slot
  int disp_slot_pct = 80;  // chance that a dispatch slot carries an op
  int gap_max = 1;  // instructions without memory access between memory ops
  int grant_latency = 40;  // acquire accepted to last grant beat
  int grant_jitter = 0;  // grant latency spread, reorders fills
  int probe_pct = 0;  // chance per cycle of a probe for another hart
  int other_write_pct = 50;  // chance that a probe to I ends in an other-hart write
  int fill_error_pct = 0;  // chance per fill beat of an injected error
  int fill_error_forced = -1;  // +fill_errors=N, replaces the test's own rate
  bit fill_double_errors = 0;  // also inject double-bit errors and corrupt beats
  int walk_latency_max = 40;
  int walk_latency_min = 0;  // least cycles from walk request to response
  bit random_init = 0;  // random inputs in reset
  bit late_answers = 0;  // planted fault: requests of before an LSU reset are answered after it
  bit stop_dispatch = 0;
  bit check_drain = 1;  // fences check the directory for drained store lines
  int acq_ready_pct = 85;  // chance per cycle that the L2 takes an acquire
  int rel_ready_pct = 85;  // chance per cycle that the L2 takes a release beat
  int rack_delay_min = 1;  // release taken to release-ack offered
  int rack_delay_max = 12;
  int pack_delay = 0;  // probe answer taken to directory update, so a release can overtake it
  int link_ack_delay = -1;  // link-reset request to acknowledge, -1 for 1 to 20 cycles
  int probe_on_grant_pct = 0;  // chance of a probe to I queued at the last beat of a grant
  int load_pipe_of[int];  // load pipe by program position, for loads that must use one pipe
  int load_gap_of[int];  // cycles a load waits after older overlapping store addresses, by position
  int store_after_load_of[int];  // a store address issues only after this load's first issue, by position
  int store_gap_of[int];  // and at least this many cycles after it
  bit flush_request = 0;  // the ROB model flushes from the op at flush_request_seq, then clears it
  int flush_request_seq;

  // One APB transfer of a back-to-back burst
  typedef struct {
    bit write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
    logic [2:0] prot;
  } apb_request_t;

  // SHARED OBJECTS
  ref_mem l2_mem;  // the L2 model's memory
  ref_mem ref_memory;  // the reference model's memory, in program_ops order
  ref_pages pages;
  ref_model model;
  lcr_csr_t csr;

  // Program of this hart in order, and the lines that the L2 model may probe
  ref_op program_ops[$];
  longint unsigned probe_lines[$];
  // Lines where a load may meet an uncorrectable error: 0 injected on a fill, 1 also corrupt in memory
  bit ue_lines[longint unsigned];
  bit lost_lines[longint unsigned];  // lines a test lost to tag errors in all three copies

  // L2 DIRECTORY OF THIS PORT
  lcr_mesi_e dir[longint unsigned];
  bit acquire_open[longint unsigned];  // acquire accepted, grant-ack not yet seen
  bit release_open[longint unsigned];  // release accepted, release-ack not yet sent
  int probe_open[longint unsigned];  // probe sent, answer not yet complete
  longint unsigned line_left_edge[longint unsigned];  // last probe, release or link reset
  bit other_sharer[longint unsigned];  // another hart holds a copy
  bit shared_lines[longint unsigned];  // lines whose odd words other harts write

  // Probe requests from the walker model and the tests: line and op
  typedef struct {
    longint unsigned line;
    lcr_prb_op_e op;
    int writes;  // other-hart writes to apply after the probe
  } probe_req_t;
  probe_req_t probe_queue[$];
  int probes_done;

  function automatic int fill_errors();
    return (fill_error_forced >= 0) ? fill_error_forced : fill_error_pct;
  endfunction

  function automatic lcr_mesi_e dir_state(longint unsigned line);
    return dir.exists(line) ? dir[line] : MESI_I;
  endfunction

  // SECDED (72,64)
  // Hsiao code: data bits 0 to 55 take the weight-3 columns in lexicographic order of their bit
  // positions, bits 56 to 63 the weight-5 columns 1f, 2f, 4f, 8f, f1, f2, f4, f8.
  function automatic logic [7:0] hsiao_column(int bit_index);
    int n = 0;
    logic [7:0] heavy[8] = '{8'h1f, 8'h2f, 8'h4f, 8'h8f, 8'hf1, 8'hf2, 8'hf4, 8'hf8};
    if (bit_index >= 56) return heavy[bit_index-56];
    for (int i = 0; i < 8; i++)
    for (int j = i + 1; j < 8; j++)
    for (int k = j + 1; k < 8; k++) begin
      if (n == bit_index) return (8'd1 << i) | (8'd1 << j) | (8'd1 << k);
      n++;
    end
    return 0;
  endfunction

  function automatic logic [7:0] ecc_encode(logic [63:0] data);
    logic [7:0] check = 0;
    for (int b = 0; b < 64; b++) if (data[b]) check ^= hsiao_column(b);
    return check;
  endfunction

  // RANDOM HELPERS
  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic lcr_csr_t default_csr(lcr_priv_e priv, lcr_satp_mode_e mode);
    lcr_csr_t value = '0;
    value.priv = priv;
    value.mpp = PRIV_M;
    value.satp_mode = mode;
    value.asid = 16'h0005;
    // Entry 15 grants everything to S and U, so lower entries can restrict.
    value.pmpaddr[15] = '1;
    value.pmpcfg[15] = 8'h1f;
    return value;
  endfunction

endpackage
