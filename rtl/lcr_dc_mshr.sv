// Miss entries of the data cache, with their allocation, the acquire queue and the MSHRs.
module lcr_dc_mshr
  import lcr_pkg::*;
#(
    parameter  int unsigned FILL_DEPTH   = 4,
    parameter  int unsigned HOLDS        = 24,
    parameter  int unsigned HOLD_CYCLES  = 128,
    parameter  int unsigned HOLD_AGE     = 256,
    localparam int unsigned VICTIM_PORTS = LD_PIPES + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // LOAD MISSES, L3
    input logic [LD_PIPES-1:0] ld_miss_i,  // live, no hit, tags readable in L2
    input logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] ld_line_i,
    input logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] next_line_i,  // L2 and C2, the lines of the next cycle
    output logic [LD_PIPES-1:0] ld_wait_o,
    output miss_wake_t [LD_PIPES-1:0] ld_mshr_o,  // wake id
    output logic [LD_PIPES-1:0] ld_full_o,
    output logic [LD_PIPES-1:0] ld_busy_o,  // slot or victim taken, replay at once

    // DRAIN MISS, C3
    input logic                   miss_valid_i,
    input logic [LINE_ADDR_W-1:0] miss_line_i,
    input logic                   miss_shared_i,
    input logic [      WAY_W-1:0] miss_way_i,
    input logic                   miss_way_free_i, // way neither reserved nor taken since C2

    // VICTIMS, one port per load pipe and one for the control pipe
    input logic [VICTIM_PORTS-1:0][SET_W-1:0] query_set_i,  // L2 and C2 choice
    output logic [VICTIM_PORTS-1:0][WAYS-1:0] reserved_o,
    input logic [LINE_ADDR_W-1:0] upgrade_line_i,  // C2 line of the control pipe
    output logic [WAYS-1:0] upgrade_reserved_o,
    input logic [VICTIM_PORTS-1:0][WAYS-1:0] alloc_block_i,  // L3 and C3 recheck
    input logic [VICTIM_PORTS-1:0] victim_valid_i,
    input logic [VICTIM_PORTS-1:0][WAY_W-1:0] victim_way_i,
    input lcr_mesi_e [VICTIM_PORTS-1:0] victim_state_i,
    input logic [VICTIM_PORTS-1:0][TAG_W-1:0] victim_tag_i,
    input logic [VICTIM_PORTS-1:0] release_hit_i,  // line waits for release-ack

    // EVICTIONS, two allocation slots
    input  logic      [1:0]                   evict_slot_ok_i,
    input  logic      [1:0]                   evict_buf_ok_i,
    output logic      [1:0]                   evict_valid_o,
    output logic      [1:0][ LINE_ADDR_W-1:0] evict_line_o,
    output lcr_mesi_e [1:0]                   evict_had_o,
    output logic      [1:0][       WAY_W-1:0] evict_way_o,
    output miss_idx_t [1:0]                   evict_mshr_o,
    output logic      [1:0][VICTIM_PORTS-1:0] evict_next_o,        // evicted line is a next line
    input  logic                              victim_read_done_i,
    input  miss_idx_t                         victim_read_mshr_i,

    // ACQUIRE, GRANT AND GRANT-ACK
    output logic      acq_valid_o,
    input  logic      acq_ready_i,
    output lcr_acq_t  acq_o,
    input  logic      gnt_valid_i,
    output logic      gnt_ready_o,
    input  lcr_gnt_t  gnt_i,
    output logic      gack_valid_o,
    input  logic      gack_ready_i,
    output lcr_gack_t gack_o,

    // FILL DATA WRITE
    output logic                            fill_wr_valid_o,
    output logic [SET_W-1:0]                fill_wr_set_o,
    output logic [WAY_W-1:0]                fill_wr_way_o,
    output logic                            fill_wr_beat_o,
    output logic [BANKS-1:0][WORD_CW_W-1:0] fill_wr_data_o,

    // FILL TAG WRITE
    output logic                        fill_valid_o,
    input  logic                        fill_ready_i,
    output logic      [LINE_ADDR_W-1:0] fill_line_o,
    output logic      [      WAY_W-1:0] fill_way_o,
    output lcr_mesi_e                   fill_state_o,
    output logic                        fill_repair_o,
    input  logic                        fill_done_i,
    input  logic                        fill_pass_i,

    // POST-GRANT HOLD
    input logic [LD_PIPES-1:0] load_hit_i,  // L3, a granted hit read the way
    input logic [LD_PIPES-1:0][SET_W-1:0] load_hit_set_i,
    input logic [LD_PIPES-1:0][WAY_W-1:0] load_hit_way_i,
    input logic drain_hit_i,
    input logic [SET_W-1:0] drain_hit_set_i,
    input logic [WAY_W-1:0] drain_hit_way_i,
    input logic way_drop_i,  // C2, the control pipe writes a way I
    input logic [SET_W-1:0] way_drop_set_i,
    input logic [WAY_W-1:0] way_drop_way_i,
    input logic [LD_PIPES-1:0] load_leave_i,  // L3, granted hit or denied
    input lq_idx_t [LD_PIPES-1:0] load_lq_i,  // L3
    input logic [LQ_DEPTH-1:0] lq_kill_i,
    input logic probe_wait_i,
    input logic [LINE_ADDR_W-1:0] probe_line_i,
    output logic probe_held_o,
    output logic probe_held_drain_o,
    output logic probe_held_loads_o,  // loads have not read it
    output logic [WAY_W-1:0] probe_held_way_o,
    output logic hold_end_o,

    // EVENTS
    output logic       mshr_free_o,       // a grant beat, first or last, was accepted
    output logic       miss_retry_o,      // drain miss lost its victim or way, retry
    output logic       fill_event_o,      // registered, waiting loads replay
    output miss_wake_t fill_event_mshr_o
);

  `include "lcr_assert.svh"

  localparam int unsigned FILL_W = $clog2(FILL_DEPTH);
  localparam int unsigned ENTRIES = MISS_ENTRIES;
  localparam int unsigned ENTRY_SLOTS = 1 << MISS_IDX_W;  // every value of an entry index
  localparam int unsigned ACQ_DEPTH = 1 << MISS_IDX_W;  // a place for every entry, pointers wrap
  localparam int unsigned ACQ_CNT_W = MISS_IDX_W + 1;
  localparam int unsigned CTRL_PORT = LD_PIPES;
  localparam int unsigned LOADS_W = 7;  // loads told to wait for one line, saturating

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic                   own;           // ACQ_M
    logic [WAY_W-1:0]       way;
    logic                   read_pending;  // M victim not yet read out of the way
    logic                   beat;          // first grant beat written
    logic [LOADS_W-1:0]     loads;         // loads told to wait for it
    logic                   drain_waiter;
  } mshr_t;

  function automatic logic [LOADS_W-1:0] add_loads(logic [LOADS_W-1:0] count, int unsigned more);
    return (32'(count) + more > 2 ** LOADS_W - 1) ? '1 : count + LOADS_W'(more);
  endfunction

  function automatic logic victim_ok(logic valid, lcr_mesi_e state, logic slot_ok, logic buf_ok);
    return valid && (state == MESI_I || (slot_ok && (state != MESI_M || buf_ok)));
  endfunction

  // STATE
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] gen_q;  // flips when the entry frees
  mshr_t entry_q[ENTRIES];

  logic [MSHR_NUM-1:0] source_busy_q;
  miss_idx_t source_entry_q[MSHR_NUM];
  logic offer_held_q;  // acquire offered and not accepted last cycle
  mshr_idx_t offer_source_q;

  miss_idx_t acq_fifo_q[ACQ_DEPTH];
  miss_idx_t acq_head_q;
  miss_idx_t acq_tail_q;
  logic [ACQ_CNT_W-1:0] acq_count_q;

  // FILL QUEUE AND HOLDS
  logic [FILL_DEPTH-1:0] fill_valid;
  logic [FILL_DEPTH-1:0] fill_written;
  logic [FILL_DEPTH-1:0][LINE_ADDR_W-1:0] fill_line;
  logic [FILL_DEPTH-1:0][WAY_W-1:0] fill_way;
  miss_wake_t [FILL_DEPTH-1:0] fill_wake;
  logic [VICTIM_PORTS-1:0][WAYS-1:0] held;
  logic [WAYS-1:0] upgrade_held;
  logic [VICTIM_PORTS-1:0][WAYS-1:0] alloc_held;
  logic [WAYS-1:0] alloc_upgrade_held;
  logic [VICTIM_PORTS-1:0] alloc_line_held;
  logic hold_new;
  logic [LINE_ADDR_W-1:0] hold_new_line;
  logic [WAY_W-1:0] hold_new_way;
  logic [LOADS_W-1:0] hold_new_loads;
  logic hold_new_drain;
  logic [LOADS_W-1:0] hold_new_joins;
  miss_wake_t hold_new_wake;

  // FREE ENTRIES
  // Slot 0 takes the lowest free entry and slot 1 the highest.
  logic [ENTRIES-1:0] free;
  miss_idx_t low_id;
  miss_idx_t high_id;
  logic any_free;
  logic two_free;

  assign free = ~valid_q;

  always_comb begin
    low_id  = '0;
    high_id = '0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (free[index]) begin
        low_id = miss_idx_t'(index);
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (free[index]) begin
        high_id = miss_idx_t'(index);
      end
    end
  end

  assign any_free = free != '0;
  assign two_free = (free & ~(ENTRIES'(1) << low_id)) != '0;

  // The generation bit flips when an entry frees, so the next miss in it has another wake id. Reads
  // by index go through a view padded to every index value, so that none can pass the array's end.
  logic [ENTRY_SLOTS-1:0] gen_view;

  assign gen_view = ENTRY_SLOTS'(gen_q);

  function automatic miss_wake_t this_wake(logic [ENTRY_SLOTS-1:0] gen, miss_idx_t id);
    return {1'(gen >> id), id};
  endfunction

  // LOOKUP
  // Requests are the two load pipes and the drain miss, in victim port order.
  logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] req_line;
  logic [VICTIM_PORTS-1:0] mshr_hit;
  logic [VICTIM_PORTS-1:0] mshr_hit_own;
  miss_idx_t [VICTIM_PORTS-1:0] mshr_hit_id;
  logic [VICTIM_PORTS-1:0] fill_hit;
  logic [VICTIM_PORTS-1:0] fill_hit_written;
  /* verilator lint_off UNUSEDSIGNAL */
  // The control port's index is found beside those of the pipes, but only loads join a fill.
  logic [VICTIM_PORTS-1:0][FILL_W-1:0] fill_hit_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_line = {miss_line_i, ld_line_i};

  // EARLY LINE COMPARES
  // The entry lines are compared with the next cycle's candidate lines one cycle ahead, because
  // the full compare in the allocation stage does not fit in front of the entry writes. An entry
  // written in between takes the compare of the request that allocated it instead.
  logic [VICTIM_PORTS-1:0][ENTRIES-1:0] entry_next;
  logic [VICTIM_PORTS-1:0][VICTIM_PORTS-1:0] req_next;
  logic [VICTIM_PORTS-1:0][VICTIM_PORTS-1:0] pair_next;
  logic [VICTIM_PORTS-1:0][ENTRIES-1:0] entry_same_q;
  logic [VICTIM_PORTS-1:0][VICTIM_PORTS-1:0] req_same_q;  // [port][request of the last cycle]
  logic [VICTIM_PORTS-1:0][VICTIM_PORTS-1:0] pair_same_q;  // requests of this cycle
  logic [1:0] slot_alloc;
  miss_idx_t [1:0] slot_id;
  logic [1:0] slot_port_ctrl;
  logic [1:0] slot_alloc_q;
  miss_idx_t [1:0] slot_id_q;
  logic slot_ctrl_q;
  logic [VICTIM_PORTS-1:0][ENTRIES-1:0] entry_match;

  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      for (int index = 0; index < ENTRIES; index++) begin
        entry_next[port][index] = entry_q[index].line == next_line_i[port];
      end
      for (int other = 0; other < VICTIM_PORTS; other++) begin
        req_next[port][other]  = req_line[other] == next_line_i[port];
        pair_next[port][other] = next_line_i[other] == next_line_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_alloc_q <= '0;
      slot_id_q    <= '0;
      slot_ctrl_q  <= 1'b0;
    end else begin
      slot_alloc_q <= slot_alloc;
      slot_id_q    <= slot_id;
      slot_ctrl_q  <= slot_port_ctrl[1];
    end
  end

  // Compares left unreset like the candidate lines they follow
  always_ff @(posedge clk_i) begin
    entry_same_q <= entry_next;
    req_same_q   <= req_next;
    pair_same_q  <= pair_next;
  end

  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      for (int index = 0; index < ENTRIES; index++) begin
        entry_match[port][index] = entry_same_q[port][index];
        if (slot_alloc_q[0] && slot_id_q[0] == miss_idx_t'(index)) begin
          entry_match[port][index] = req_same_q[port][0];
        end
        if (slot_alloc_q[1] && slot_id_q[1] == miss_idx_t'(index)) begin
          entry_match[port][index] = slot_ctrl_q ? req_same_q[port][CTRL_PORT] : req_same_q[port][1];
        end
        entry_match[port][index] = entry_match[port][index] && valid_q[index];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      mshr_hit[port] = 1'b0;
      mshr_hit_own[port] = 1'b0;
      mshr_hit_id[port] = '0;
      fill_hit[port] = 1'b0;
      fill_hit_written[port] = 1'b0;
      fill_hit_index[port] = '0;
      for (int index = 0; index < ENTRIES; index++) begin
        if (entry_match[port][index]) begin
          mshr_hit[port] = 1'b1;
          mshr_hit_own[port] = entry_q[index].own;
          mshr_hit_id[port] = miss_idx_t'(index);
        end
      end
      for (int index = 0; index < FILL_DEPTH; index++) begin
        if (fill_valid[index] && fill_line[index] == req_line[port]) begin
          fill_hit[port] = !fill_written[index];
          fill_hit_written[port] = fill_written[index];
          fill_hit_index[port] = FILL_W'(index);
        end
      end
    end
  end

  // A miss found in the cycle of its line's tag write is decided here with the line already
  // present, so it replays rather than joining the fill. A victim is fresh when the op now in C2
  // does not touch its way and pipe 0 does not take the same one in this cycle. The reservations
  // need no second look, because the victim masks already held the ways that this stage could
  // reserve. They are checked by assertions only.
  logic [VICTIM_PORTS-1:0][WAYS-1:0] alloc_reserved;
  logic [WAYS-1:0] upgrade_alloc_reserved;  // assertions only, the holds of other lines
  logic [VICTIM_PORTS-1:0] victim_fresh;
  logic [LD_PIPES-1:0] victim_lost;

  always_comb begin
    upgrade_alloc_reserved = '0;
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      alloc_reserved[port] = alloc_held[port];
      for (int index = 0; index < ENTRIES; index++) begin
        if (valid_q[index] && entry_q[index].line[SET_W-1:0] == req_line[port][SET_W-1:0]) begin
          alloc_reserved[port][entry_q[index].way] = 1'b1;
        end
      end
      for (int index = 0; index < FILL_DEPTH; index++) begin
        if (fill_valid[index] && !fill_written[index] &&
            fill_line[index][SET_W-1:0] == req_line[port][SET_W-1:0]) begin
          alloc_reserved[port][fill_way[index]] = 1'b1;
        end
      end
      if (port == CTRL_PORT) begin
        upgrade_alloc_reserved = alloc_upgrade_held;
        for (int index = 0; index < ENTRIES; index++) begin
          if (valid_q[index] && entry_q[index].line[SET_W-1:0] == req_line[port][SET_W-1:0]) begin
            upgrade_alloc_reserved[entry_q[index].way] = 1'b1;
          end
        end
        for (int index = 0; index < FILL_DEPTH; index++) begin
          if (fill_valid[index] && !fill_written[index] &&
              fill_line[index][SET_W-1:0] == req_line[port][SET_W-1:0]) begin
            upgrade_alloc_reserved[fill_way[index]] = 1'b1;
          end
        end
      end
      victim_fresh[port] = !alloc_block_i[port][victim_way_i[port]] &&
          !(port != 0 && ld_miss_i[0] && victim_valid_i[0] &&
            req_line[port][SET_W-1:0] == req_line[0][SET_W-1:0] &&
            victim_way_i[port] == victim_way_i[0]);
    end
  end

  assign victim_lost = victim_valid_i[LD_PIPES-1:0] & ~victim_fresh[LD_PIPES-1:0];

  // RESERVED WAYS
  // Ways of MSHRs, of fills not yet written and of lines in post-grant hold are never victims.
  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      reserved_o[port] = held[port];
      for (int index = 0; index < ENTRIES; index++) begin
        if (valid_q[index] && entry_q[index].line[SET_W-1:0] == query_set_i[port]) begin
          reserved_o[port][entry_q[index].way] = 1'b1;
        end
      end
      for (int index = 0; index < FILL_DEPTH; index++) begin
        if (fill_valid[index] && !fill_written[index] &&
            fill_line[index][SET_W-1:0] == query_set_i[port]) begin
          reserved_o[port][fill_way[index]] = 1'b1;
        end
      end
    end
  end

  // A hold on the upgrade's own line does not block it.
  always_comb begin
    upgrade_reserved_o = upgrade_held;
    for (int index = 0; index < ENTRIES; index++) begin
      if (valid_q[index] && entry_q[index].line[SET_W-1:0] == query_set_i[CTRL_PORT]) begin
        upgrade_reserved_o[entry_q[index].way] = 1'b1;
      end
    end
    for (int index = 0; index < FILL_DEPTH; index++) begin
      if (fill_valid[index] && !fill_written[index] &&
          fill_line[index][SET_W-1:0] == query_set_i[CTRL_PORT]) begin
        upgrade_reserved_o[fill_way[index]] = 1'b1;
      end
    end
  end

  // ALLOCATION
  // No miss is taken while the link is in reset, or while a probe waits on a line in post-grant
  // hold, because a new hold could then keep that probe waiting.
  logic open;
  logic ctrl_upgrade;
  logic ctrl_ok;
  logic ctrl_alloc;
  logic ctrl_join;
  logic [LD_PIPES-1:0] join_ctrl;
  logic [LD_PIPES-1:0] join_mshr;
  logic [LD_PIPES-1:0] join_fill;
  logic [LD_PIPES-1:0] need;
  logic [LD_PIPES-1:0] alloc;
  logic pipe1_join_pipe0;
  logic pipe1_room;
  mshr_t [1:0] slot_entry;

  assign open = link_up_i && !(probe_wait_i && probe_held_o);

  assign ctrl_upgrade = miss_shared_i;
  assign ctrl_ok = ctrl_upgrade ? miss_way_free_i : victim_fresh[CTRL_PORT] && victim_ok(
      victim_valid_i[CTRL_PORT], victim_state_i[CTRL_PORT], evict_slot_ok_i[1], evict_buf_ok_i[1]
  );
  assign ctrl_alloc = miss_valid_i && open && !mshr_hit[CTRL_PORT] && !fill_hit[CTRL_PORT] &&
      !fill_hit_written[CTRL_PORT] && !release_hit_i[CTRL_PORT] && two_free && ctrl_ok;
  assign ctrl_join = miss_valid_i && open && mshr_hit[CTRL_PORT] && mshr_hit_own[CTRL_PORT];

  // No later event may follow a drain miss that loses its way or meets its line's tag write, so
  // the miss makes one itself.
  assign miss_retry_o = miss_valid_i && open && !mshr_hit[CTRL_PORT] && !fill_hit[CTRL_PORT] &&
      !release_hit_i[CTRL_PORT] && (fill_hit_written[CTRL_PORT] || two_free && (ctrl_upgrade ?
      !miss_way_free_i : victim_valid_i[CTRL_PORT] && !victim_fresh[CTRL_PORT]));

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_join
    assign join_mshr[pipe] = ld_miss_i[pipe] && open && mshr_hit[pipe];
    assign join_fill[pipe] = ld_miss_i[pipe] && open && !mshr_hit[pipe] && fill_hit[pipe];
    assign join_ctrl[pipe] = ctrl_alloc && pair_same_q[pipe][CTRL_PORT];
    assign need[pipe] = ld_miss_i[pipe] && !mshr_hit[pipe] && !fill_hit[pipe] &&
        !fill_hit_written[pipe] && !join_ctrl[pipe] && !release_hit_i[pipe] && open;
  end

  assign pipe1_join_pipe0 = alloc[0] && pair_same_q[1][0];
  assign pipe1_room = two_free || (any_free && !alloc[0]);

  assign alloc[0] = need[0] && any_free && victim_fresh[0] && victim_ok(
      victim_valid_i[0], victim_state_i[0], evict_slot_ok_i[0], evict_buf_ok_i[0]
  );
  assign alloc[1] = need[1] && !pipe1_join_pipe0 && !ctrl_alloc && pipe1_room &&
      !(ld_miss_i[0] && pair_same_q[1][0]) && victim_fresh[1] &&
      victim_ok(
      victim_valid_i[1], victim_state_i[1], evict_slot_ok_i[1], evict_buf_ok_i[1]
  );

  assign slot_alloc = {ctrl_alloc || alloc[1], alloc[0]};
  assign slot_id = {high_id, low_id};
  assign slot_port_ctrl = {ctrl_alloc, 1'b0};

  // Victim lines against the next lines, for the release lookup of the next cycle
  logic [VICTIM_PORTS-1:0][VICTIM_PORTS-1:0] victim_next;

  always_comb begin
    for (int victim = 0; victim < VICTIM_PORTS; victim++) begin
      for (int port = 0; port < VICTIM_PORTS; port++) begin
        victim_next[victim][port] =
            {victim_tag_i[victim], req_line[victim][SET_W-1:0]} == next_line_i[port];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      lcr_mesi_e state;
      logic [LINE_ADDR_W-1:0] line;
      logic [WAY_W-1:0] way;
      logic [TAG_W-1:0] tag;
      logic evict;
      // Each port is read by a constant index, because an index that reaches only some of the ports
      // is left x past them in the reference for the equivalence check.
      state = slot_port_ctrl[slot] ? victim_state_i[CTRL_PORT] : victim_state_i[slot];
      line = slot_port_ctrl[slot] ? req_line[CTRL_PORT] : req_line[slot];
      way = slot_port_ctrl[slot] ? victim_way_i[CTRL_PORT] : victim_way_i[slot];
      tag = slot_port_ctrl[slot] ? victim_tag_i[CTRL_PORT] : victim_tag_i[slot];
      evict = !(slot_port_ctrl[slot] && ctrl_upgrade) && state != MESI_I;

      slot_entry[slot].line = line;
      slot_entry[slot].own = slot_port_ctrl[slot];
      slot_entry[slot].way = (slot_port_ctrl[slot] && ctrl_upgrade) ? miss_way_i : way;
      slot_entry[slot].read_pending = evict && state == MESI_M;
      slot_entry[slot].beat = 1'b0;
      slot_entry[slot].loads = '0;
      slot_entry[slot].drain_waiter = slot_port_ctrl[slot];

      evict_valid_o[slot] = slot_alloc[slot] && evict;
      evict_line_o[slot] = {tag, line[SET_W-1:0]};
      evict_had_o[slot] = state;
      evict_way_o[slot] = way;
      evict_mshr_o[slot] = slot_id[slot];
      evict_next_o[slot] = slot_port_ctrl[slot] ? victim_next[CTRL_PORT] : victim_next[slot];
    end
  end

  // LOAD RESPONSES
  // A pipe 1 miss that finds the second slot taken by the drain replays at once. So does a miss
  // whose victim was taken in the cycle between its choice and this one, and a miss whose line
  // had its tag written meanwhile.
  miss_idx_t [LD_PIPES-1:0] ld_entry;  // entry counted for a wait outside the fill queue

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_rsp
    always_comb begin
      ld_wait_o[pipe] = 1'b1;
      ld_mshr_o[pipe] = '0;
      ld_entry[pipe]  = '0;
      if (join_mshr[pipe]) begin
        ld_entry[pipe]  = mshr_hit_id[pipe];
        ld_mshr_o[pipe] = this_wake(gen_view, mshr_hit_id[pipe]);
      end else if (join_fill[pipe]) begin
        ld_mshr_o[pipe] = fill_wake[fill_hit_index[pipe]];
      end else if (join_ctrl[pipe]) begin
        ld_entry[pipe]  = high_id;
        ld_mshr_o[pipe] = this_wake(gen_view, high_id);
      end else if (pipe == 1 && pipe1_join_pipe0) begin
        ld_entry[pipe]  = low_id;
        ld_mshr_o[pipe] = this_wake(gen_view, low_id);
      end else if (alloc[pipe]) begin
        ld_entry[pipe]  = slot_id[pipe];
        ld_mshr_o[pipe] = this_wake(gen_view, slot_id[pipe]);
      end else begin
        ld_wait_o[pipe] = 1'b0;
      end
      ld_wait_o[pipe] = ld_miss_i[pipe] && ld_wait_o[pipe];
      ld_busy_o[pipe] = ld_miss_i[pipe] && open && !mshr_hit[pipe] && fill_hit_written[pipe] ||
          need[pipe] && any_free && victim_lost[pipe] && !(pipe == 1 && pipe1_join_pipe0) ||
          pipe == 1 && need[pipe] && !pipe1_join_pipe0 && ctrl_alloc;
      ld_full_o[pipe] = ld_miss_i[pipe] && !ld_wait_o[pipe] && !ld_busy_o[pipe];
    end
  end

  // WAITING LOADS
  // Every load told to wait counts for the MSHR or fill entry it waits for, so that the hold can
  // end once as many loads have read the line.
  logic [LD_PIPES-1:0] wait_mshr;
  logic [LD_PIPES-1:0] wait_fill;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_wait
    assign wait_mshr[pipe] = ld_wait_o[pipe] && !join_fill[pipe];
    assign wait_fill[pipe] = join_fill[pipe];
  end

  function automatic int unsigned waits_on_mshr(logic [LD_PIPES-1:0] waits,
                                                miss_idx_t [LD_PIPES-1:0] ids, miss_idx_t id);
    int unsigned count;
    count = 0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (waits[pipe] && ids[pipe] == id) begin
        count++;
      end
    end
    return count;
  endfunction

  // GRANT AND FILL
  // The beat's MSHR names its entry, which gives the set and way of the data write and the line and
  // waiting ops of the fill queue entry.
  logic gnt_fire;
  logic gnt_last;
  mshr_idx_t gnt_source;
  miss_idx_t gnt_id;
  mshr_t gnt_entry;

  assign gnt_source = gnt_i.source[MSHR_IDX_W-1:0];
  assign gnt_id = source_entry_q[gnt_source];

  // The entry of the beat, selected over the entries alone so that no read passes the array's end
  always_comb begin
    gnt_entry = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (gnt_id == miss_idx_t'(index)) begin
        gnt_entry = entry_q[index];
      end
    end
  end

  assign gnt_fire = gnt_valid_i && gnt_ready_o;
  assign gnt_last = gnt_fire && gnt_i.beat;

  lcr_dc_fill #(
      .FILL_DEPTH(FILL_DEPTH),
      .LOADS_W   (LOADS_W)
  ) u_fill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up_i),
      .gnt_valid_i       (gnt_valid_i),
      .gnt_ready_o       (gnt_ready_o),
      .gnt_i             (gnt_i),
      .gnt_entry_i       (gnt_id),
      .gnt_line_i        (gnt_entry.line),
      .gnt_way_i         (gnt_entry.way),
      .gnt_read_pending_i(gnt_entry.read_pending),
      .gnt_wake_i        (this_wake(gen_view, gnt_id)),
      .gnt_loads_i       (add_loads(gnt_entry.loads, waits_on_mshr(wait_mshr, ld_entry, gnt_id))),
      .gnt_drain_i       (gnt_entry.drain_waiter),
      .victim_read_done_i(victim_read_done_i),
      .victim_read_mshr_i(victim_read_mshr_i),
      .fill_wr_valid_o   (fill_wr_valid_o),
      .fill_wr_set_o     (fill_wr_set_o),
      .fill_wr_way_o     (fill_wr_way_o),
      .fill_wr_beat_o    (fill_wr_beat_o),
      .fill_wr_data_o    (fill_wr_data_o),
      .fill_valid_o      (fill_valid_o),
      .fill_ready_i      (fill_ready_i),
      .fill_line_o       (fill_line_o),
      .fill_way_o        (fill_way_o),
      .fill_state_o      (fill_state_o),
      .fill_repair_o     (fill_repair_o),
      .fill_done_i       (fill_done_i),
      .fill_pass_i       (fill_pass_i),
      .gack_valid_o      (gack_valid_o),
      .gack_ready_i      (gack_ready_i),
      .gack_o            (gack_o),
      .queue_valid_o     (fill_valid),
      .queue_written_o   (fill_written),
      .queue_line_o      (fill_line),
      .queue_way_o       (fill_way),
      .queue_wake_o      (fill_wake),
      .join_i            (wait_fill),
      .join_index_i      (fill_hit_index[LD_PIPES-1:0]),
      .written_o         (hold_new),
      .written_line_o    (hold_new_line),
      .written_way_o     (hold_new_way),
      .written_loads_o   (hold_new_loads),
      .written_drain_o   (hold_new_drain),
      .written_joins_o   (hold_new_joins),
      .written_wake_o    (hold_new_wake),
      .fill_event_o      (fill_event_o),
      .fill_event_mshr_o (fill_event_mshr_o)
  );

  // The wake goes out at the first beat as well, because the last beat follows it back to back and a
  // refused miss takes several cycles to come back through the load pipe.
  assign mshr_free_o = gnt_fire;


  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      gen_q   <= '0;
      for (int index = 0; index < ENTRIES; index++) begin
        entry_q[index] <= '0;
      end
    end else begin
      if (victim_read_done_i) begin
        entry_q[victim_read_mshr_i].read_pending <= 1'b0;
      end

      if (gnt_fire) begin
        entry_q[gnt_id].beat <= 1'b1;
        if (gnt_i.beat) begin
          valid_q[gnt_id] <= 1'b0;
          gen_q[gnt_id]   <= !gen_view[gnt_id];
        end
      end

      for (int index = 0; index < ENTRIES; index++) begin
        entry_q[index].loads <=
            add_loads(entry_q[index].loads, waits_on_mshr(wait_mshr, ld_entry, miss_idx_t'(index)));
      end
      if (ctrl_join) begin
        entry_q[mshr_hit_id[CTRL_PORT]].drain_waiter <= 1'b1;
      end

      for (int slot = 0; slot < 2; slot++) begin
        if (slot_alloc[slot]) begin
          valid_q[slot_id[slot]] <= 1'b1;
          entry_q[slot_id[slot]] <= slot_entry[slot];
          entry_q[slot_id[slot]].loads <= add_loads(
              '0, waits_on_mshr(wait_mshr, ld_entry, slot_id[slot])
          );
        end
      end
    end
  end

  // ACQUIRE QUEUE
  // Allocation pushes the entry and never waits for an MSHR or the channel. The head is offered
  // with the lowest free MSHR, and an offer that was not accepted keeps its MSHR, because a lower
  // one that frees meanwhile would change the message on the channel.
  // With every MSHR busy, the head is offered on the MSHR whose last beat is accepted in this very
  // cycle. This path runs from the grant inputs to the acquire outputs, and it is what keeps an
  // MSHR busy for exactly the L2's 40 cycles a miss rather than 41. While a probe waits on a held
  // line no new offer is made, so no MSHR is taken that could fill ahead of the waiting ops.
  logic acq_fire;
  logic [1:0] acq_push;
  logic [MSHR_NUM-1:0] source_free;
  logic source_reuse;
  mshr_idx_t low_source;
  mshr_idx_t acq_source;
  miss_idx_t acq_entry;

  assign source_free = ~source_busy_q;

  always_comb begin
    low_source = '0;
    for (int index = MSHR_NUM - 1; index >= 0; index--) begin
      if (source_free[index]) begin
        low_source = mshr_idx_t'(index);
      end
    end
  end

  assign source_reuse = source_free == '0 && gnt_last;
  assign acq_source = offer_held_q ? offer_source_q : source_reuse ? gnt_source : low_source;
  assign acq_entry = acq_fifo_q[acq_head_q];
  assign acq_valid_o = link_up_i && acq_count_q != '0 && (source_free != '0 || source_reuse) &&
      (offer_held_q || open);
  assign acq_fire = acq_valid_o && acq_ready_i;
  assign acq_push = slot_alloc;

  logic [ENTRY_SLOTS-1:0] own_view;
  logic [ENTRY_SLOTS-1:0][LINE_ADDR_W-1:0] line_view;

  always_comb begin
    own_view  = '0;
    line_view = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      own_view[index]  = entry_q[index].own;
      line_view[index] = entry_q[index].line;
    end
  end

  always_comb begin
    acq_o = '0;
    acq_o.op = own_view[acq_entry] ? ACQ_M : ACQ_S;
    acq_o.source = SOURCE_W'(acq_source);
    acq_o.addr = {line_view[acq_entry], LINE_OFF_W'(0)};
    acq_o.size = SIZE_D;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_head_q  <= '0;
      acq_tail_q  <= '0;
      acq_count_q <= '0;
      for (int index = 0; index < ACQ_DEPTH; index++) begin
        acq_fifo_q[index] <= '0;
      end
    end else begin
      if (acq_push[0]) begin
        acq_fifo_q[acq_tail_q] <= slot_id[0];
      end
      if (acq_push[1]) begin
        acq_fifo_q[acq_tail_q+miss_idx_t'(acq_push[0])] <= slot_id[1];
      end
      acq_tail_q <= acq_tail_q + miss_idx_t'(acq_push[0]) + miss_idx_t'(acq_push[1]);
      acq_head_q <= acq_head_q + miss_idx_t'(acq_fire);
      acq_count_q <= acq_count_q + ACQ_CNT_W'(acq_push[0]) + ACQ_CNT_W'(acq_push[1]) -
          ACQ_CNT_W'(acq_fire);
    end
  end

  // MSHRS
  // An MSHR is taken by an accepted acquire and freed by the last beat of its grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_busy_q  <= '0;
      offer_held_q   <= 1'b0;
      offer_source_q <= '0;
      for (int index = 0; index < MSHR_NUM; index++) begin
        source_entry_q[index] <= '0;
      end
    end else begin
      offer_held_q   <= acq_valid_o && !acq_ready_i;
      offer_source_q <= acq_source;
      if (gnt_last) begin
        source_busy_q[gnt_source] <= 1'b0;
      end
      if (acq_fire) begin
        source_busy_q[acq_source]  <= 1'b1;
        source_entry_q[acq_source] <= acq_entry;
      end
    end
  end

  // POST-GRANT HOLD
  logic [LD_PIPES-1:0] ld_line_bit;
  miss_wake_t [1:0] slot_wake;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_line_bit
    assign ld_line_bit[pipe] = ld_line_i[pipe][0];
  end

  assign slot_wake = {this_wake(gen_view, slot_id[1]), this_wake(gen_view, slot_id[0])};

  lcr_dc_hold #(
      .HOLDS      (HOLDS),
      .HOLD_CYCLES(HOLD_CYCLES),
      .HOLD_AGE   (HOLD_AGE),
      .LOADS_W    (LOADS_W)
  ) u_hold (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .new_i               (hold_new),
      .new_line_i          (hold_new_line),
      .new_way_i           (hold_new_way),
      .new_loads_i         (hold_new_loads),
      .new_drain_i         (hold_new_drain),
      .new_joins_i         (hold_new_joins),
      .new_wake_i          (hold_new_wake),
      .query_set_i         (query_set_i),
      .held_o              (held),
      .upgrade_line_i      (upgrade_line_i),
      .upgrade_held_o      (upgrade_held),
      .alloc_line_i        (req_line),
      .alloc_held_o        (alloc_held),
      .alloc_upgrade_held_o(alloc_upgrade_held),
      .alloc_line_held_o   (alloc_line_held),
      .load_hit_i          (load_hit_i),
      .load_hit_set_i      (load_hit_set_i),
      .load_hit_way_i      (load_hit_way_i),
      .drain_hit_i         (drain_hit_i),
      .drain_hit_set_i     (drain_hit_set_i),
      .drain_hit_way_i     (drain_hit_way_i),
      .way_drop_i          (way_drop_i),
      .way_drop_set_i      (way_drop_set_i),
      .way_drop_way_i      (way_drop_way_i),
      .wait_i              (ld_wait_o),
      .wait_wake_i         (ld_mshr_o),
      .leave_i             (load_leave_i),
      .pass_lq_i           (load_lq_i),
      .pass_line_bit_i     (ld_line_bit),
      .lq_kill_i           (lq_kill_i),
      .alloc_i             (slot_alloc),
      .alloc_wake_i        (slot_wake),
      .probe_wait_i        (probe_wait_i),
      .probe_line_i        (probe_line_i),
      .probe_held_o        (probe_held_o),
      .probe_held_drain_o  (probe_held_drain_o),
      .probe_held_loads_o  (probe_held_loads_o),
      .probe_held_way_o    (probe_held_way_o),
      .hold_end_o          (hold_end_o)
  );

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_acq, acq_valid_o, acq_ready_i, acq_o)
  `LCR_ASSERT_KNOWN(a_valid_known, acq_valid_o)
  `LCR_ASSERT(a_idle_in_link_reset, !link_up_i |-> !acq_valid_o)
  `LCR_ASSERT(
      a_grant_for_live_mshr,
      gnt_fire |-> gnt_i.source < SOURCE_W'(MSHR_NUM) && source_busy_q[gnt_source] && valid_q[gnt_id])
  `LCR_ASSERT(a_grant_kind, gnt_fire |-> gnt_i.op inside {GNT_S, GNT_E, GNT_M})
  `LCR_ASSERT(a_grant_own, gnt_fire && gnt_entry.own |-> gnt_i.op == GNT_M)
  `LCR_ASSERT(a_grant_not_denied, gnt_fire |-> !gnt_i.denied)
  `LCR_ASSERT(a_beat_order, gnt_fire |-> gnt_entry.beat == gnt_i.beat)
  `LCR_ASSERT(a_alloc_free, slot_alloc[0] |-> !valid_q[slot_id[0]])
  `LCR_ASSERT(a_victim_unreserved_0, alloc[0] |-> !alloc_reserved[0][victim_way_i[0]])
  `LCR_ASSERT(a_victim_unreserved_1, alloc[1] |-> !alloc_reserved[1][victim_way_i[1]])
  `LCR_ASSERT(a_way_unreserved_ctrl,
              ctrl_alloc && !ctrl_upgrade |-> !alloc_reserved[CTRL_PORT][victim_way_i[CTRL_PORT]])
  `LCR_ASSERT(a_way_unreserved_upgrade,
              ctrl_alloc && ctrl_upgrade |-> !upgrade_alloc_reserved[miss_way_i])
  `LCR_ASSERT(a_alloc_free_1, slot_alloc[1] |-> !valid_q[slot_id[1]])
  `LCR_ASSERT(a_alloc_distinct, slot_alloc == 2'b11 |-> slot_id[0] != slot_id[1])
  `LCR_ASSERT(a_alloc_lines_differ,
              slot_alloc == 2'b11 |-> slot_entry[0].line != slot_entry[1].line)
  `LCR_ASSERT(a_acq_no_overflow, 32'(acq_count_q) + 32'(acq_push[0]) + 32'(acq_push[1]) <= ENTRIES)
  `LCR_ASSERT(a_entries_counted, $countones(valid_q) == $countones(source_busy_q)
              + 32'(acq_count_q))
  `LCR_ASSERT(a_acq_head_live, acq_count_q != '0 |-> valid_q[acq_entry])
  `LCR_ASSERT(
      a_offer_source_free,
      acq_valid_o |-> !source_busy_q[acq_source] || source_reuse && acq_source == gnt_source)
  `LCR_ASSERT(a_held_offer_kept, offer_held_q && acq_valid_o |-> acq_source == offer_source_q)
  `LCR_ASSERT(a_no_wait_and_full, (ld_wait_o & ld_full_o) == '0)
  for (genvar port = 0; port < VICTIM_PORTS; port++) begin : g_early_check
    for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
      `LCR_ASSERT(
          a_early_entry_match,
          entry_match[port][index] == (valid_q[index] && entry_q[index].line == req_line[port]))
    end
    for (genvar other = 0; other < VICTIM_PORTS; other++) begin : g_pair
      `LCR_ASSERT(a_early_pair_match,
                  pair_same_q[port][other] == (req_line[other] == req_line[port]))
    end
  end
  for (genvar a = 0; a < MSHR_NUM; a++) begin : g_source
    `LCR_ASSERT(a_source_entry_live, source_busy_q[a] |-> valid_q[source_entry_q[a]])
    for (genvar b = a + 1; b < MSHR_NUM; b++) begin : g_pair
      `LCR_ASSERT(a_one_source_per_entry,
                  source_busy_q[a] && source_busy_q[b] |-> source_entry_q[a] != source_entry_q[b])
    end
  end
  for (genvar a = 0; a < ENTRIES; a++) begin : g_unique
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_pair
      `LCR_ASSERT(a_one_mshr_per_line,
                  valid_q[a] && valid_q[b] |-> entry_q[a].line != entry_q[b].line)
    end
    for (genvar f = 0; f < FILL_DEPTH; f++) begin : g_fill
      `LCR_ASSERT(
          a_mshr_not_in_fill,
          valid_q[a] && fill_valid[f] && !fill_written[f] |-> entry_q[a].line != fill_line[f])
    end
  end
  // A line is fetched again only after its hold has ended, so no hold outlives the way it names.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_held_line
    `LCR_ASSERT(a_no_miss_of_held_line, alloc[pipe] |-> !alloc_line_held[pipe])
  end
  `LCR_ASSERT(a_no_drain_miss_of_held_line,
              ctrl_alloc && !ctrl_upgrade |-> !alloc_line_held[CTRL_PORT])
  `LCR_COVER(c_secondary_miss, ld_miss_i[0] && mshr_hit[0])
  `LCR_COVER(c_acquire_waits_for_mshr, link_up_i && acq_count_q != '0 && source_free == '0)
  `LCR_COVER(c_last_mshr_offered, acq_fire && $countones(source_free)
             == 1 && acq_count_q > ACQ_CNT_W'(1))
  `LCR_COVER(c_offer_held, offer_held_q && acq_valid_o)
  `LCR_COVER(c_source_reused_at_last_beat, acq_fire && source_reuse)
  `LCR_COVER(c_join_waiting_entry,
             ld_miss_i[0] && join_mshr[0] && !entry_q[mshr_hit_id[0]].beat && source_free == '0)
  `LCR_COVER(c_join_fill_queue, ld_miss_i[0] && !mshr_hit[0] && fill_hit[0])
  `LCR_COVER(c_two_allocations, slot_alloc == 2'b11)
  `LCR_COVER(c_pipe1_joins_pipe0, ld_miss_i[1] && pipe1_join_pipe0)
  `LCR_COVER(c_drain_alloc, ctrl_alloc && !ctrl_upgrade)
  `LCR_COVER(c_drain_upgrade, ctrl_alloc && ctrl_upgrade)
  `LCR_COVER(c_drain_miss_retry, miss_retry_o)
  `LCR_COVER(c_pipe1_busy, ld_busy_o[1])
  `LCR_COVER(c_victim_lost, ld_miss_i[0] && need[0] && victim_lost[0])
  `LCR_COVER(c_miss_meets_tag_write, ld_miss_i[0] && fill_hit_written[0])
  `LCR_COVER(c_full, ld_full_o[0] && !any_free)
  `LCR_COVER(c_set_reserved, ld_full_o[0] && any_free && !victim_valid_i[0])
  `LCR_COVER(c_dirty_victim, evict_valid_o[0] && evict_had_o[0] == MESI_M)
  `LCR_COVER(c_miss_under_hold, ld_miss_i[0] && link_up_i && probe_wait_i && probe_held_o)
  `LCR_COVER(c_upgrade_past_own_hold, upgrade_reserved_o != reserved_o[CTRL_PORT])

endmodule
