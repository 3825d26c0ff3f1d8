// Directed store-load, load-load and LR ordering cases of the load queue's checks.
module tb_lcr_ord;
  import lcr_pkg::*;

  localparam int unsigned SRC_W = 3;
  localparam logic [SRC_W-1:0] SRC_CACHE = 3'b001;
  localparam logic [SRC_W-1:0] SRC_SQ = 3'b010;
  localparam logic [LINE_ADDR_W-1:0] LINE = LINE_ADDR_W'(56'h00_0000_8004_0000 >> LINE_OFF_W);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT INPUTS
  lq_idx_t head;
  logic [LQ_DEPTH-1:0] from_head;
  rob_idx_t rob_head;
  logic [LQ_DEPTH-1:0] valid;
  logic [LQ_DEPTH-1:0] pa_valid;
  logic [LQ_DEPTH-1:0] done;
  logic [LQ_DEPTH-1:0] faulted;
  logic [LQ_DEPTH-1:0] inflight;
  logic [LQ_DEPTH-1:0] mark;
  logic [LQ_DEPTH-1:0][SRC_W-1:0] src;
  pa_t [LQ_DEPTH-1:0] pa;
  lcr_size_e [LQ_DEPTH-1:0] size;
  rob_idx_t [LQ_DEPTH-1:0] rob_idx;
  sq_idx_t [LQ_DEPTH-1:0] sq_tail;
  sq_idx_t [LQ_DEPTH-1:0] fwd_idx;
  logic [LD_PIPES-1:0] l2_valid;
  lq_idx_t [LD_PIPES-1:0] l2_lq_idx;
  lcr_ord_load_t [LD_PIPES-1:0] l3_load;
  logic [LD_PIPES-1:0] l3_done;
  logic [LD_PIPES-1:0] l3_fault;
  lcr_ord_load_t [LD_PIPES-1:0] l4_load;
  lcr_ld_result_t [LD_PIPES-1:0] ld_result;
  logic [LD_PIPES-1:0][SRC_W-1:0] ld_result_src;
  sq_idx_t [LD_PIPES-1:0] ld_result_fwd_idx;
  logic [LD_PIPES-1:0] vec_l2_valid;
  lq_idx_t [LD_PIPES-1:0] vec_l2_lq_idx;
  logic [LD_PIPES-1:0] vec_l3_read;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] vec_l3_line;
  lcr_ord_search_t [1:0] search;
  logic lr_check_valid;
  logic [LINE_ADDR_W-1:0] lr_check_line;
  logic ordrep_valid;
  rob_idx_t ordrep_rob_idx;

  lcr_ord dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .head_i             (head),
      .from_head_i        (from_head),
      .rob_head_i         (rob_head),
      .valid_i            (valid),
      .pa_valid_i         (pa_valid),
      .done_i             (done),
      .faulted_i          (faulted),
      .inflight_i         (inflight),
      .mark_i             (mark),
      .src_i              (src),
      .pa_i               (pa),
      .size_i             (size),
      .rob_idx_i          (rob_idx),
      .sq_tail_i          (sq_tail),
      .fwd_idx_i          (fwd_idx),
      .l2_valid_i         (l2_valid),
      .l2_lq_idx_i        (l2_lq_idx),
      .l3_load_i          (l3_load),
      .l3_done_i          (l3_done),
      .l3_fault_i         (l3_fault),
      .l4_load_i          (l4_load),
      .ld_result_i        (ld_result),
      .ld_result_src_i    (ld_result_src),
      .ld_result_fwd_idx_i(ld_result_fwd_idx),
      .vec_l2_valid_i     (vec_l2_valid),
      .vec_l2_lq_idx_i    (vec_l2_lq_idx),
      .vec_l3_read_i      (vec_l3_read),
      .vec_l3_line_i      (vec_l3_line),
      .search_i           (search),
      .lr_check_valid_i   (lr_check_valid),
      .lr_check_line_i    (lr_check_line),
      .ordrep_valid_o     (ordrep_valid),
      .ordrep_rob_idx_o   (ordrep_rob_idx)
  );

  int unsigned checks;
  int unsigned errors;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // STATE
  task automatic set_head(int index, rob_idx_t head_rob);
    head = lq_idx_t'(index);
    for (int i = 0; i < LQ_DEPTH; i++) from_head[i] = i >= index;
    rob_head = head_rob;
  endtask

  task automatic clear_all();
    set_head(0, '0);
    {valid, pa_valid, done, faulted, inflight, mark} = '0;
    src = '0;
    pa = '0;
    size = '{default: SIZE_B};
    rob_idx = '0;
    sq_tail = '0;
    fwd_idx = '0;
    l2_valid = '0;
    l2_lq_idx = '0;
    l3_load = '0;
    l3_done = '0;
    l3_fault = '0;
    l4_load = '0;
    ld_result = '0;
    ld_result_src = '0;
    ld_result_fwd_idx = '0;
    vec_l2_valid = '0;
    vec_l2_lq_idx = '0;
    vec_l3_read = '0;
    vec_l3_line = '0;
    search = '0;
    lr_check_valid = 1'b0;
    lr_check_line = '0;
  endtask

  function automatic pa_t line_pa(int offset);
    return {LINE, LINE_OFF_W'(offset)};
  endfunction

  // A translated live load at an offset of the line, done from the given sources or still in flight
  task automatic add_load(int index, rob_idx_t rob, int offset, lcr_size_e load_size, logic is_done,
                          logic [SRC_W-1:0] sources);
    valid[index]    = 1'b1;
    pa_valid[index] = 1'b1;
    done[index]     = is_done;
    inflight[index] = !is_done;
    src[index]      = is_done ? sources : '0;
    pa[index]       = line_pa(offset);
    size[index]     = load_size;
    rob_idx[index]  = rob;
  endtask

  // A store of the line with bytes [offset, offset + count) searched in this cycle
  task automatic store_search(int port, rob_idx_t rob, sq_idx_t sq_idx, int offset, int count);
    search[port].valid   = 1'b1;
    search[port].rob_idx = rob;
    search[port].sq_idx  = sq_idx;
    search[port].line    = LINE;
    search[port].mask    = '0;
    for (int b = offset; b < offset + count; b++) search[port].mask[b] = 1'b1;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic expect_report(string name, logic want, rob_idx_t want_rob);
    #1;
    checks++;
    if (ordrep_valid !== want || (want && ordrep_rob_idx !== want_rob))
      fail($sformatf(
           "%s: report %0b ROB %0d, expected %0b ROB %0d",
           name,
           ordrep_valid,
           ordrep_rob_idx,
           want,
           want_rob
           ));
  endtask

  // STORE-LOAD, LOAD IN L3
  // The load has its data in L3 when the store address is written, and its entry is still in flight
  // and not done in the next cycle, because its result reaches the queue in L4.
  task automatic load_in_l3(string name, rob_idx_t store_rob, int store_offset, logic l3_valid,
                            logic want);
    clear_all();
    set_head(0, 8'd10);
    add_load(5, 8'd20, 16, SIZE_W, 1'b0, '0);
    l3_load[1] = '{
        valid: l3_valid,
        lq_idx: lq_idx_t'(5),
        rob_idx: 8'd20,
        pa: line_pa(16),
        size: SIZE_W
    };
    store_search(0, store_rob, sq_idx_t'(3), store_offset, 4);
    tick();
    search  = '0;
    l3_load = '0;
    expect_report(name, want, 8'd20);
    tick();
    expect_report({name, ", one cycle later"}, 1'b0, '0);
  endtask

  // STORE-LOAD, COMPLETED LOAD
  task automatic completed_load(string name, logic [SRC_W-1:0] sources, sq_idx_t forward_idx,
                                logic want);
    clear_all();
    set_head(0, 8'd10);
    add_load(7, 8'd30, 8, SIZE_D, 1'b1, sources);
    sq_tail[7] = sq_idx_t'(12);
    fwd_idx[7] = forward_idx;
    store_search(0, 8'd15, sq_idx_t'(6), 12, 2);
    tick();
    search = '0;
    expect_report(name, want, 8'd30);
  endtask

  // OLDEST VIOLATOR ACROSS THE RING END
  task automatic oldest_across_wrap();
    clear_all();
    set_head(60, 8'd100);
    add_load(2, 8'd120, 0, SIZE_D, 1'b1, SRC_CACHE);
    add_load(65, 8'd110, 0, SIZE_D, 1'b1, SRC_CACHE);
    add_load(70, 8'd115, 0, SIZE_D, 1'b1, SRC_CACHE);
    store_search(1, 8'd105, sq_idx_t'(1), 4, 1);
    tick();
    search = '0;
    expect_report("oldest of three violators across the ring end", 1'b1, 8'd110);
  endtask

  // LOAD-LOAD
  // The older load is in L2 in cycle t, completes in L3 in t+1 and gives its result in L4 in t+2. The
  // younger marked load of its line that has its data is reported no later than t+2.
  task automatic load_load(string name, lcr_ld_outcome_e outcome, logic kill_younger, logic want);
    clear_all();
    set_head(0, 8'd40);
    add_load(2, 8'd45, 0, SIZE_D, 1'b0, '0);
    add_load(3, 8'd46, 32, SIZE_D, 1'b1, SRC_CACHE);
    mark[3] = 1'b1;
    l2_valid[0] = 1'b1;
    l2_lq_idx[0] = lq_idx_t'(2);
    tick();
    l2_valid = '0;
    l3_load[0] = '{
        valid: 1'b1,
        lq_idx: lq_idx_t'(2),
        rob_idx: 8'd45,
        pa: line_pa(0),
        size: SIZE_D
    };
    l3_done[0] = outcome == LD_DONE;
    tick();
    l3_load = '0;
    l3_done = '0;
    l4_load[0] = '{
        valid: 1'b1,
        lq_idx: lq_idx_t'(2),
        rob_idx: 8'd45,
        pa: line_pa(0),
        size: SIZE_D
    };
    ld_result[0].valid = 1'b1;
    ld_result[0].lq_idx = lq_idx_t'(2);
    ld_result[0].outcome = outcome;
    ld_result[0].reason = RP_BANK;
    ld_result_src[0] = SRC_CACHE;
    if (kill_younger) valid[3] = 1'b0;
    expect_report(name, want, 8'd46);
    tick();
    ld_result = '0;
    l4_load   = '0;
  endtask

  // LR
  task automatic lr_read();
    clear_all();
    set_head(0, 8'd50);
    add_load(9, 8'd52, 40, SIZE_H, 1'b1, SRC_CACHE);
    add_load(10, 8'd53, 40, SIZE_H, 1'b1, SRC_CACHE);
    mark[10] = 1'b1;
    lr_check_valid = 1'b1;
    lr_check_line = LINE;
    tick();
    lr_check_valid = 1'b0;
    expect_report("marked load behind an LR read", 1'b1, 8'd53);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    clear_all();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expect_report("first cycle after reset", 1'b0, '0);

    load_in_l3("load in L3 under an older store", 8'd15, 18, 1'b1, 1'b1);
    load_in_l3("load in L3 under a younger store", 8'd25, 18, 1'b1, 1'b0);
    load_in_l3("load in L3 beside the store bytes", 8'd15, 20, 1'b1, 1'b0);
    load_in_l3("no load in L3", 8'd15, 18, 1'b0, 1'b0);

    completed_load("load done from the cache", SRC_CACHE, '0, 1'b1);
    completed_load("load forwarded from a store older than the checked one", SRC_SQ, sq_idx_t'(4),
                   1'b1);
    completed_load("load forwarded from a store younger than the checked one", SRC_SQ, sq_idx_t'(9),
                   1'b0);

    oldest_across_wrap();

    load_load("younger marked load behind a completing load", LD_DONE, 1'b0, 1'b1);
    load_load("older load that replays", LD_REPLAY, 1'b0, 1'b0);
    load_load("younger load killed before the report", LD_DONE, 1'b1, 1'b0);

    lr_read();

    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
