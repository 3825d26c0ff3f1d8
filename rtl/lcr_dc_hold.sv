// Post-grant hold tracker of the data cache miss path.
module lcr_dc_hold
  import lcr_pkg::*;
#(
    parameter  int unsigned HOLDS        = 24,
    parameter  int unsigned HOLD_CYCLES  = 128,
    parameter  int unsigned HOLD_AGE     = 256,
    parameter  int unsigned LOADS_W      = 7,
    localparam int unsigned VICTIM_PORTS = LD_PIPES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // NEW HOLD, at the fill tag write
    input logic                         new_i,
    input logic       [LINE_ADDR_W-1:0] new_line_i,
    input logic       [      WAY_W-1:0] new_way_i,
    input logic       [    LOADS_W-1:0] new_loads_i,
    input logic                         new_drain_i,
    input logic       [    LOADS_W-1:0] new_joins_i,  // joins of the tag write cycle
    input miss_wake_t                   new_wake_i,

    // HELD WAYS
    input  logic [VICTIM_PORTS-1:0][      SET_W-1:0] query_set_i,
    output logic [VICTIM_PORTS-1:0][       WAYS-1:0] held_o,
    input  logic [ LINE_ADDR_W-1:0]                  upgrade_line_i,
    output logic [        WAYS-1:0]                  upgrade_held_o,        // holds of other lines
    input  logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] alloc_line_i,          // L3 and C3
    output logic [VICTIM_PORTS-1:0][       WAYS-1:0] alloc_held_o,          // assertions only
    output logic [        WAYS-1:0]                  alloc_upgrade_held_o,  // assertions only
    output logic [VICTIM_PORTS-1:0]                  alloc_line_held_o,     // assertions only

    // USES OF THE LINE
    input logic [LD_PIPES-1:0] load_hit_i,  // L3, a granted hit read the way
    input logic [LD_PIPES-1:0][SET_W-1:0] load_hit_set_i,
    input logic [LD_PIPES-1:0][WAY_W-1:0] load_hit_way_i,
    input logic drain_hit_i,
    input logic [SET_W-1:0] drain_hit_set_i,
    input logic [WAY_W-1:0] drain_hit_way_i,
    input logic way_drop_i,  // C2, the control pipe writes a way I
    input logic [SET_W-1:0] way_drop_set_i,
    input logic [WAY_W-1:0] way_drop_way_i,

    // WAITER TABLE, passes in L3 by load queue entry
    input logic [LD_PIPES-1:0] wait_i,  // told to wait
    input miss_wake_t [LD_PIPES-1:0] wait_wake_i,
    input logic [LD_PIPES-1:0] leave_i,  // granted hit, or denied
    input lq_idx_t [LD_PIPES-1:0] pass_lq_i,
    input logic [LD_PIPES-1:0] pass_line_bit_i,  // PA[6]
    input logic [LQ_DEPTH-1:0] lq_kill_i,
    input logic [1:0] alloc_i,  // miss entry allocated
    input miss_wake_t [1:0] alloc_wake_i,

    // PROBE
    input  logic                   probe_wait_i,
    input  logic [LINE_ADDR_W-1:0] probe_line_i,
    output logic                   probe_held_o,
    output logic                   probe_held_drain_o,
    output logic                   probe_held_loads_o,  // loads have not read it
    output logic [      WAY_W-1:0] probe_held_way_o,
    output logic                   hold_end_o
);

  `include "lcr_assert.svh"

  localparam int unsigned HOLD_W = $clog2(HOLDS);
  localparam int unsigned TIMER_W = $clog2(HOLD_CYCLES);
  localparam int unsigned AGE_W = $clog2(HOLD_AGE);
  localparam int unsigned CTRL_PORT = LD_PIPES;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic [LOADS_W-1:0]     loads;       // waiting loads that have not read the line yet
    logic                   drain_wait;
    logic [TIMER_W-1:0]     timer;
    logic [AGE_W-1:0]       age;
    miss_wake_t             wake;
  } hold_t;

  typedef struct packed {
    logic       valid;
    miss_wake_t wake;
    logic       line_bit;
  } place_t;

  function automatic logic [LOADS_W-1:0] add_loads(logic [LOADS_W-1:0] count, int unsigned more);
    return (32'(count) + more > 2 ** LOADS_W - 1) ? '1 : count + LOADS_W'(more);
  endfunction

  logic [HOLDS-1:0] hold_valid_q;
  hold_t hold_q[HOLDS];
  logic [HOLD_W-1:0] new_index;

  // HELD WAYS
  // A held way is never a victim. An upgrade keeps its line in its way, so a hold on that same
  // line does not block it. Without this exception a drain that must upgrade a line held for
  // flushed loads would retry until the hold ends.
  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      held_o[port] = '0;
      for (int index = 0; index < HOLDS; index++) begin
        if (hold_valid_q[index] && hold_q[index].line[SET_W-1:0] == query_set_i[port]) begin
          held_o[port][hold_q[index].way] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    upgrade_held_o = '0;
    for (int index = 0; index < HOLDS; index++) begin
      if (hold_valid_q[index] && hold_q[index].line[SET_W-1:0] == query_set_i[CTRL_PORT] &&
          hold_q[index].line != upgrade_line_i) begin
        upgrade_held_o[hold_q[index].way] = 1'b1;
      end
    end
  end

  // The same at the allocation stage, which checks its choices against them
  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      alloc_held_o[port] = '0;
      alloc_line_held_o[port] = 1'b0;
      for (int index = 0; index < HOLDS; index++) begin
        if (hold_valid_q[index] && hold_q[index].line[SET_W-1:0] == alloc_line_i[port][SET_W-1:0]) begin
          alloc_held_o[port][hold_q[index].way] = 1'b1;
        end
        if (hold_valid_q[index] && hold_q[index].line == alloc_line_i[port]) begin
          alloc_line_held_o[port] = 1'b1;
        end
      end
    end
    alloc_upgrade_held_o = alloc_held_o[CTRL_PORT];
    for (int index = 0; index < HOLDS; index++) begin
      if (hold_valid_q[index] && hold_q[index].line == alloc_line_i[CTRL_PORT]) begin
        alloc_upgrade_held_o[hold_q[index].way] = 1'b0;
      end
    end
  end

  // NEW HOLD PLACE
  // A new hold takes the lowest free entry. Only with every entry taken does it replace one, the
  // oldest by age, because a hold replaced early lets a probe take a line that its drain or loads
  // have not used yet.
  // Every live age steps by one each cycle and a new hold starts at age 0, so the oldest live hold is
  // the one written first. A write-order matrix keeps that order, and the oldest entry is the one
  // written before every other, found by an AND across its row instead of a search over the ages.
  // It is read only with every entry taken, when each entry has been written since reset.
  localparam int unsigned PAIRS = HOLDS * (HOLDS - 1) / 2;

  logic free_found;
  logic [HOLD_W-1:0] free_index;
  logic [HOLDS-1:0] free_first;  // lowest free entry, one-hot
  logic [PAIRS-1:0] order_q;  // per pair of entries, the lower index was written first
  logic [HOLDS-1:0][HOLDS-1:0] written_before;  // row entry written before column entry
  logic [HOLDS-1:0] oldest;
  logic [HOLD_W-1:0] oldest_index;
  logic [HOLDS-1:0] written;

  // Bit of order_q that holds the pair first < second
  function automatic int unsigned pair_bit(int unsigned first, int unsigned second);
    return first * (2 * HOLDS - first - 1) / 2 + second - first - 1;
  endfunction

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int index = HOLDS - 1; index >= 0; index--) begin
      if (!hold_valid_q[index]) begin
        free_found = 1'b1;
        free_index = HOLD_W'(index);
      end
    end
  end

  assign free_first = ~hold_valid_q & (hold_valid_q + HOLDS'(1));

  always_comb begin
    written_before = '0;
    for (int first = 0; first < HOLDS; first++) begin
      for (int second = first + 1; second < HOLDS; second++) begin
        written_before[first][second] = order_q[pair_bit(first, second)];
        written_before[second][first] = !order_q[pair_bit(first, second)];
      end
    end
    oldest_index = '0;
    for (int index = 0; index < HOLDS; index++) begin
      oldest[index] = (written_before[index] | (HOLDS'(1) << index)) == '1;
      oldest_index  = oldest_index | ({HOLD_W{oldest[index]}} & HOLD_W'(index));
    end
  end

  assign new_index = free_found ? free_index : oldest_index;
  assign written   = free_found ? free_first : oldest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else if (new_i) begin
      for (int first = 0; first < HOLDS; first++) begin
        for (int second = first + 1; second < HOLDS; second++) begin
          if (written[first]) begin
            order_q[pair_bit(first, second)] <= 1'b0;
          end
          if (written[second]) begin
            order_q[pair_bit(first, second)] <= 1'b1;
          end
        end
      end
    end
  end

  // HOLD TRACKER
  // A filled line that some op waits for holds probes until a load hits it and, for a drain
  // miss, until the drain's tag check hits it. The timer counts only cycles in which a probe
  // waits for the line. A hold whose ops were all flushed would otherwise keep its way out of
  // victim choice until it is replaced, so every hold also ends HOLD_AGE cycles after its fill.
  logic [HOLDS-1:0] hold_load_wait;
  logic [HOLDS-1:0] hold_drain_wait;
  logic [HOLDS-1:0] hold_probed;
  logic [HOLDS-1:0] hold_expired;
  logic [HOLDS-1:0] hold_aged;
  logic [HOLDS-1:0] hold_dropped;
  logic [HOLDS-1:0] hold_finish;

  logic [HOLDS-1:0][LOADS_W-1:0] hold_loads;
  logic [HOLDS-1:0] waiters_gone;  // waiter table holds no place for the probed hold

  // Loads that join the fill in the cycle of its tag write are added to the new hold one cycle
  // later, which keeps the allocation lookups off the hold entries. No probe can meet the hold in
  // that cycle, because the grant-ack leaves only after the tag write.
  logic late_join_valid_q;
  logic [HOLD_W-1:0] late_join_index_q;
  logic [LOADS_W-1:0] late_join_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_join_valid_q <= 1'b0;
      late_join_index_q <= '0;
      late_join_count_q <= '0;
    end else begin
      late_join_valid_q <= new_i;
      late_join_index_q <= new_index;
      late_join_count_q <= new_joins_i;
    end
  end

  // Each load pass that read the held way takes one waiting load off the count.
  always_comb begin
    for (int index = 0; index < HOLDS; index++) begin
      hold_loads[index] = hold_q[index].loads;
      if (late_join_valid_q && late_join_index_q == HOLD_W'(index)) begin
        hold_loads[index] = add_loads(hold_loads[index], 32'(late_join_count_q));
      end
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        if (load_hit_i[pipe] && load_hit_set_i[pipe] == hold_q[index].line[SET_W-1:0] &&
            load_hit_way_i[pipe] == hold_q[index].way && hold_loads[index] != '0) begin
          hold_loads[index] = hold_loads[index] - LOADS_W'(1);
        end
      end
      if (waiters_gone[index]) begin
        hold_loads[index] = '0;
      end
      hold_load_wait[index] = hold_loads[index] != '0;
      hold_drain_wait[index] = hold_q[index].drain_wait &&
          !(drain_hit_i && drain_hit_set_i == hold_q[index].line[SET_W-1:0] &&
            drain_hit_way_i == hold_q[index].way);
      hold_probed[index] = probe_wait_i && probe_line_i == hold_q[index].line;
      hold_expired[index] = hold_probed[index] && hold_q[index].timer == TIMER_W'(HOLD_CYCLES - 1);
      hold_aged[index] = hold_q[index].age == AGE_W'(HOLD_AGE - 1);
      hold_dropped[index] = way_drop_i && way_drop_set_i == hold_q[index].line[SET_W-1:0] &&
          way_drop_way_i == hold_q[index].way;
      hold_finish[index] = hold_valid_q[index] &&
          (!hold_load_wait[index] && !hold_drain_wait[index] || hold_expired[index] ||
           hold_aged[index] || hold_dropped[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      for (int index = 0; index < HOLDS; index++) begin
        hold_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < HOLDS; index++) begin
        hold_q[index].loads      <= hold_loads[index];
        hold_q[index].drain_wait <= hold_drain_wait[index];
        if (hold_probed[index]) begin
          hold_q[index].timer <= hold_q[index].timer + TIMER_W'(1);
        end
        if (hold_valid_q[index] && !hold_aged[index]) begin
          hold_q[index].age <= hold_q[index].age + AGE_W'(1);
        end
        if (hold_finish[index]) begin
          hold_valid_q[index] <= 1'b0;
        end
        if (new_i && written[index]) begin
          hold_valid_q[index] <= 1'b1;
          hold_q[index].line <= new_line_i;
          hold_q[index].way <= new_way_i;
          hold_q[index].loads <= new_loads_i;
          hold_q[index].drain_wait <= new_drain_i;
          hold_q[index].timer <= '0;
          hold_q[index].age <= '0;
          hold_q[index].wake <= new_wake_i;
        end
      end
    end
  end

  // PROBE
  // The held-line flag is registered from probe_held_loads_o, so a hold that ends or is replaced in
  // this cycle no longer counts. The flag then clears with the tracker entry, before the probe's C0.
  // Of two entries on the probed line the highest index is taken. The pick is one-hot and read
  // through an AND-OR to keep the late finish flags off a chain over the entries.
  logic [HOLD_W-1:0] probe_index;
  miss_wake_t probe_wake;
  logic [HOLDS-1:0] probe_match;
  logic [HOLDS-1:0] probe_pick;
  logic [HOLDS-1:0] pick_drain;
  logic [HOLDS-1:0] pick_loads;

  always_comb begin
    for (int index = 0; index < HOLDS; index++) begin
      probe_match[index] = hold_valid_q[index] && hold_q[index].line == probe_line_i;
    end
    for (int index = 0; index < HOLDS; index++) begin
      probe_pick[index] = probe_match[index] && (probe_match >> (index + 1)) == '0;
      pick_drain[index] = probe_pick[index] && hold_q[index].drain_wait;
      pick_loads[index] = probe_pick[index] && hold_q[index].loads != '0 && !hold_finish[index];
    end
  end

  // A pick that the new hold replaces in this cycle does not count
  assign probe_held_o = probe_match != '0;
  assign probe_held_drain_o = pick_drain != '0;
  assign probe_held_loads_o = pick_loads != '0 && !(new_i && (probe_pick & written) != '0);

  always_comb begin
    probe_held_way_o = '0;
    probe_index = '0;
    probe_wake = '0;
    for (int index = 0; index < HOLDS; index++) begin
      probe_held_way_o = probe_held_way_o | ({WAY_W{probe_pick[index]}} & hold_q[index].way);
      probe_index = probe_index | ({HOLD_W{probe_pick[index]}} & HOLD_W'(index));
      probe_wake = probe_wake | ({$bits(miss_wake_t) {probe_pick[index]}} & hold_q[index].wake);
    end
  end

  // WAITER TABLE
  // Two places per load queue entry, each naming a fill that the entry's load waits for, with
  // PA[6] of its line so that the halves of a split load keep one place each. The kill mask is
  // registered, and a wait reported in the kill's cycle or the next is dropped with it.
  place_t [LQ_DEPTH-1:0][1:0] place_q;
  logic [LQ_DEPTH-1:0] older_q;  // the place written first
  logic [LQ_DEPTH-1:0] kill_q;
  logic [LQ_DEPTH-1:0][LD_PIPES-1:0] pass_here;  // the pipe's pass is of this entry
  logic [LQ_DEPTH-1:0][LD_PIPES-1:0] wait_here;
  logic [LQ_DEPTH-1:0][LD_PIPES-1:0] wait_place;

  // Pipe 0 takes the place of the rule, and a wait of pipe 1 to the same entry takes the other.
  function automatic logic pick_place(place_t [1:0] places, logic older, logic line_bit);
    if (places[0].valid && places[0].line_bit == line_bit) return 1'b0;
    if (places[1].valid && places[1].line_bit == line_bit) return 1'b1;
    if (!places[0].valid) return 1'b0;
    if (!places[1].valid) return 1'b1;
    return older;
  endfunction

  logic same_entry_waits;

  assign same_entry_waits = wait_i == '1 && pass_lq_i[0] == pass_lq_i[1];

  // Every entry picks its place from its own registers for both pipes, so the pass's entry is never
  // selected out of the table and its write enable is the index compare alone.
  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        pass_here[entry][pipe] = pass_lq_i[pipe] == lq_idx_t'(entry);
        wait_here[entry][pipe] = wait_i[pipe] && pass_here[entry][pipe];
        wait_place[entry][pipe] = pick_place(place_q[entry], older_q[entry], pass_line_bit_i[pipe]);
      end
      if (wait_here[entry] == '1) begin
        wait_place[entry][1] = !wait_place[entry][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      kill_q <= lq_kill_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= '0;
      older_q <= '0;
    end else begin
      for (int entry = 0; entry < LQ_DEPTH; entry++) begin
        for (int place = 0; place < 2; place++) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (alloc_i[slot] && place_q[entry][place].wake == alloc_wake_i[slot]) begin
              place_q[entry][place].valid <= 1'b0;
            end
          end
          for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
            if (leave_i[pipe] && pass_here[entry][pipe] &&
                place_q[entry][place].line_bit == pass_line_bit_i[pipe]) begin
              place_q[entry][place].valid <= 1'b0;
            end
          end
        end
        for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
          if (wait_here[entry][pipe]) begin
            place_q[entry][wait_place[entry][pipe]].valid <= 1'b1;
            place_q[entry][wait_place[entry][pipe]].wake <= wait_wake_i[pipe];
            place_q[entry][wait_place[entry][pipe]].line_bit <= pass_line_bit_i[pipe];
            older_q[entry] <= !wait_place[entry][pipe];
          end
        end
        if (wait_here[entry] == '1) begin
          older_q[entry] <= wait_place[entry][0];
        end
        if (kill_q[entry]) begin
          place_q[entry] <= '0;
        end
      end
    end
  end

  // The probed hold's wake id is registered, compared with every place in the next cycle, and
  // the result registered again. No load is told to wait while a probe waits on a held line, so
  // the two cycles of delay lose no place.
  logic compare_valid_q;
  logic [HOLD_W-1:0] compare_index_q;
  miss_wake_t compare_wake_q;
  logic found_valid_q;
  logic found_q;
  logic [HOLD_W-1:0] found_index_q;
  miss_wake_t found_wake_q;
  logic found;

  always_comb begin
    found = 1'b0;
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      for (int place = 0; place < 2; place++) begin
        if (place_q[entry][place].valid && place_q[entry][place].wake == compare_wake_q) begin
          found = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_index_q <= '0;
      compare_wake_q  <= '0;
      found_valid_q   <= 1'b0;
      found_q         <= 1'b0;
      found_index_q   <= '0;
      found_wake_q    <= '0;
    end else begin
      compare_valid_q <= probe_wait_i && probe_held_loads_o;
      compare_index_q <= probe_index;
      compare_wake_q  <= probe_wake;
      found_valid_q   <= compare_valid_q;
      found_q         <= found;
      found_index_q   <= compare_index_q;
      found_wake_q    <= compare_wake_q;
    end
  end

  always_comb begin
    for (int index = 0; index < HOLDS; index++) begin
      waiters_gone[index] = found_valid_q && !found_q && found_index_q == HOLD_W'(index) &&
          hold_q[index].wake == found_wake_q && probe_wait_i &&
          probe_line_i == hold_q[index].line;
    end
  end

  assign hold_end_o = hold_finish != '0;

  // ASSERTIONS
  `LCR_ASSERT(a_new_index_in_range, 32'(new_index) < HOLDS)
  `LCR_ASSERT(a_replace_only_when_full, new_i && hold_valid_q[new_index] |-> hold_valid_q == '1)
  `LCR_ASSERT(a_written_matches, written == HOLDS'(1) << new_index)
  `LCR_ASSERT(a_oldest_one_hot, !free_found |-> $onehot(oldest))
  for (genvar index = 0; index < HOLDS; index++) begin : g_assert_oldest
    `LCR_ASSERT(a_replace_oldest,
                new_i && !free_found |-> hold_q[index].age <= hold_q[new_index].age)
  end
  // The write order of two live holds is the order of their ages
  for (genvar first = 0; first < HOLDS; first++) begin : g_assert_order
    for (genvar second = first + 1; second < HOLDS; second++) begin : g_pair
      `LCR_ASSERT(a_order_by_age,
                  hold_valid_q[first] && hold_valid_q[second] |->
                  written_before[first][second] == (hold_q[first].age > hold_q[second].age))
    end
  end
  `LCR_COVER(c_hold_replaced, new_i && hold_valid_q == '1)
  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_assert_entry
    `LCR_ASSERT(a_waits_take_two_places,
                wait_here[entry] == '1 |-> wait_place[entry][0] != wait_place[entry][1])
  end
  `LCR_ASSERT(a_no_wait_under_held_probe, probe_wait_i && probe_held_o |-> wait_i == '0)
  `LCR_COVER(c_waiters_gone, waiters_gone != '0)
  `LCR_COVER(c_same_entry_waits, same_entry_waits)
  `LCR_COVER(c_hold_expires, hold_expired != '0)
  `LCR_COVER(c_hold_used, (hold_finish & ~hold_expired) != '0)
  `LCR_COVER(c_hold_aged, (hold_valid_q & hold_aged) != '0)
  `LCR_COVER(c_hold_dropped, (hold_valid_q & hold_dropped) != '0)
  `LCR_COVER(c_probed_hold_dropped, (hold_valid_q & hold_dropped & hold_probed) != '0)

endmodule
