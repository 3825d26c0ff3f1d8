// LOAD-TO-USE
// A hit issued in cycle t is woken in t+1 and writes back in t+3, so a dependent issues in t+4. Every
// load below hits, and each pass that writes back without a cancel is timed at the ports, by pipe and by
// what else ran in its issue cycle. A pass that a conflict cancelled is not a hit pass and is only counted.
localparam int ISSUE_TO_WRITEBACK = 3;
localparam int WAKEUP_TO_WRITEBACK = 2;
localparam int USE_SAMPLES_MIN = 16;  // timed hits needed in each group

typedef enum int {
  BESIDE_NOTHING,
  BESIDE_STORE_ADDRESS,
  BESIDE_VECTOR_OP
} beside_e;

typedef struct {
  longint unsigned issue;
  int pipe;
  beside_e beside;
  longint unsigned wakeup;
  int passes;
  bit cancelled;
  longint unsigned writeback;
} use_timing_t;

use_timing_t use_timing[int];  // by program position
bit use_watch = 0;

function automatic bit vector_op_in_flight();
  for (rob_idx_t i = u_rob.head; i != u_rob.tail; i++) begin
    if (u_rob.rob[i] == null || u_rob.rob[i].killed || u_rob.rob[i].vec == null) continue;
    if (u_rob.rob[i].vec.issued && !u_rob.rob[i].op_done) return 1;
  end
  return 0;
endfunction

always @(negedge clk) begin
  if (rst_n && use_watch) begin
    automatic bit store_now = sta_issue_valid && sta_issue_ready;
    automatic bit vector_now = vector_op_in_flight();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_issue_valid[p] && ld_issue_ready[p] && u_rob.ld_offer[p] != null &&
          u_rob.ld_offer[p].op != null && !u_rob.ld_offer[p].wrong_path) begin
        automatic use_timing_t entry;
        entry.issue = cycle;
        entry.pipe = p;
        entry.beside = vector_now ? BESIDE_VECTOR_OP : store_now ? BESIDE_STORE_ADDRESS :
            BESIDE_NOTHING;
        entry.wakeup = 0;
        entry.passes = 0;
        entry.cancelled = 0;
        entry.writeback = 0;
        use_timing[u_rob.ld_offer[p].op.seq] = entry;
      end
      if (ld_wakeup_valid[p]) begin
        automatic int seq = seq_of_rob(ld_wakeup_rob_idx[p]);
        if (seq >= 0 && use_timing.exists(seq)) begin
          use_timing[seq].passes++;
          if (use_timing[seq].passes == 1) use_timing[seq].wakeup = cycle;
        end
      end
      if (ld_cancel_valid[p]) begin
        automatic int seq = seq_of_rob(ld_cancel_rob_idx[p]);
        if (seq >= 0 && use_timing.exists(seq)) use_timing[seq].cancelled = 1;
      end
      if (ld_wb_valid[p]) begin
        automatic int seq = seq_of_rob(ld_wb[p].rob_idx);
        if (seq >= 0 && use_timing.exists(seq) && use_timing[seq].writeback == 0)
          use_timing[seq].writeback = cycle;
      end
    end
  end
end

// Hits on the warm lines, every second one pinned to each pipe
function automatic void hit_loads(longint unsigned hot[$], int count, int delay_max);
  for (int n = 0; n < count; n++) begin
    longint unsigned va = hot[urange(0, hot.size()-1)] + 8 * urange(0, 7);
    ref_op op = load(va, 8 >> urange(0, 3), 0, urange(0, delay_max), 0);
    load_pipe_of[op.seq] = n % LD_PIPES;
  end
endfunction

task automatic test_load_to_use();
  // verilator no_inline_task
  longint unsigned hot[$];
  longint unsigned store_lines[$];
  int samples[LD_PIPES][3];
  int shortest[LD_PIPES][3];
  int longest[LD_PIPES][3];
  int wake_shortest[LD_PIPES][3];
  int wake_longest[LD_PIPES][3];
  int cancelled = 0;
  int wrong = 0;
  string beside_names[3] = '{"nothing", "a store address", "a vector operation"};
  map_vec();
  commit_width_pct = 100;
  disp_slot_pct = 100;
  gap_max = 0;

  // Warm lines: loads read 16 lines, stores write 16 others held in M, vector ops read 4 KiB
  for (int i = 0; i < 16; i++) hot.push_back(lines[i]);
  for (int i = 16; i < 32; i++) store_lines.push_back(lines[i]);
  foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
  foreach (store_lines[i]) void'(store(store_lines[i], 8, {$urandom, $urandom}, 0, 0));
  for (longint unsigned offset = 0; offset < 4096; offset += 64)
    void'(load(VEC_VA + offset, 8, 0, 0, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle("warming up");
  randomize_vregs();
  use_watch = 1;

  // Hits alone
  hit_loads(hot, 200, 6);
  wait_idle("hits alone");

  // Hits beside store addresses, with every port busy
  issue_gap_pct   = 0;
  issue_delay_max = 2;
  for (int n = 0; n < 300; n++) begin
    hit_loads(hot, 2, 2);
    if (n % 2 == 0)
      void'(store(
          store_lines[urange(
              0, store_lines.size()-1
          )] + 8 * urange(
              0, 7
          ),
          8,
          {
            $urandom, $urandom
          },
          urange(
              0, 2
          ),
          0
      ));
  end
  wait_idle("hits beside store addresses");

  // Hits younger than group loads, element loads and vector stores in flight
  vrf_ready_pct = 100;
  for (int round = 0; round < 24; round++) begin
    case (round % 3)
      0: void'(vop(0, VMODE_UNIT, 0, 3, vlmax_of(0, 3), VEC_VA + 256 * urange(0, 8), 8));
      1: void'(vop(0, VMODE_STRIDED, 0, 0, 32, VEC_VA + 64 * urange(0, 8), 16, 0, 1, 0, 72));
      default:
      void'(vop(1, VMODE_UNIT, 3, 1, vlmax_of(3, 1), VEC_VA + 2048 + 64 * urange(0, 8), 24));
    endcase
    hit_loads(hot, 24, 4);
  end
  wait_idle("hits beside vector operations");
  use_watch = 0;

  // Figures
  foreach (samples[p, b]) begin
    samples[p][b] = 0;
    shortest[p][b] = 1000;
    longest[p][b] = 0;
    wake_shortest[p][b] = 1000;
    wake_longest[p][b] = 0;
  end
  foreach (use_timing[seq]) begin
    use_timing_t entry = use_timing[seq];
    int to_writeback;
    int from_wakeup;
    if (entry.writeback == 0) continue;
    if (entry.cancelled || entry.passes != 1) begin
      cancelled++;
      continue;
    end
    to_writeback = int'(entry.writeback - entry.issue);
    from_wakeup  = int'(entry.writeback - entry.wakeup);
    samples[entry.pipe][entry.beside]++;
    if (to_writeback < shortest[entry.pipe][entry.beside])
      shortest[entry.pipe][entry.beside] = to_writeback;
    if (to_writeback > longest[entry.pipe][entry.beside])
      longest[entry.pipe][entry.beside] = to_writeback;
    if (from_wakeup < wake_shortest[entry.pipe][entry.beside])
      wake_shortest[entry.pipe][entry.beside] = from_wakeup;
    if (from_wakeup > wake_longest[entry.pipe][entry.beside])
      wake_longest[entry.pipe][entry.beside] = from_wakeup;
    if (to_writeback != ISSUE_TO_WRITEBACK || from_wakeup != WAKEUP_TO_WRITEBACK) begin
      wrong++;
      fail($sformatf(
           "load #%0d on pipe %0d beside %s: issue %0d, wakeup %0d, writeback %0d, expected %0d and %0d cycles",
           seq,
           entry.pipe,
           beside_names[entry.beside],
           entry.issue,
           entry.wakeup,
           entry.writeback,
           ISSUE_TO_WRITEBACK,
           WAKEUP_TO_WRITEBACK
           ));
    end
  end
  for (int p = 0; p < LD_PIPES; p++) begin
    for (int b = 0; b < 3; b++) begin
      $display(
          "PERF load_to_use pipe %0d beside %s: %0d hits, issue to writeback %0d to %0d, wakeup to data %0d to %0d",
          p, beside_names[b], samples[p][b], shortest[p][b], longest[p][b], wake_shortest[p][b],
          wake_longest[p][b]);
      check(samples[p][b] >= USE_SAMPLES_MIN, $sformatf(
            "pipe %0d beside %s: %0d timed hits, at least %0d needed",
            p,
            beside_names[b],
            samples[p][b],
            USE_SAMPLES_MIN
            ));
    end
  end
  $display("load-to-use: %0d passes cancelled and not timed, %0d timed hits off the figure",
           cancelled, wrong);
  check_vec_ops_ended();
  drain_and_compare();
endtask
