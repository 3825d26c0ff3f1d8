// Grant beats, fill queue and grant-ack of the data cache miss path.
module lcr_dc_fill
  import lcr_pkg::*;
#(
    parameter  int unsigned FILL_DEPTH = 4,
    parameter  int unsigned LOADS_W    = 7,
    localparam int unsigned FILL_W     = $clog2(FILL_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // GRANT BEATS, with the miss entry that the beat's MSHR serves
    input logic gnt_valid_i,
    output logic gnt_ready_o,
    input lcr_gnt_t gnt_i,
    input miss_idx_t gnt_entry_i,
    input logic [LINE_ADDR_W-1:0] gnt_line_i,
    input logic [WAY_W-1:0] gnt_way_i,
    input logic gnt_read_pending_i,  // M victim not yet read out of the way
    input miss_wake_t gnt_wake_i,
    input logic [LOADS_W-1:0] gnt_loads_i,  // with the waits of this cycle
    input logic gnt_drain_i,
    input logic victim_read_done_i,
    input miss_idx_t victim_read_mshr_i,

    // FILL DATA WRITE
    output logic                            fill_wr_valid_o,
    output logic [SET_W-1:0]                fill_wr_set_o,
    output logic [WAY_W-1:0]                fill_wr_way_o,
    output logic                            fill_wr_beat_o,
    output logic [BANKS-1:0][WORD_CW_W-1:0] fill_wr_data_o,

    // FILL TAG WRITE
    output logic fill_valid_o,
    input logic fill_ready_i,
    output logic [LINE_ADDR_W-1:0] fill_line_o,
    output logic [WAY_W-1:0] fill_way_o,
    output lcr_mesi_e fill_state_o,
    output logic fill_repair_o,  // marked, repairs its set first
    input logic fill_done_i,
    input logic fill_pass_i,  // C2, the oldest unwritten fill passes again

    // GRANT-ACK
    output logic      gack_valid_o,
    input  logic      gack_ready_i,
    output lcr_gack_t gack_o,

    // QUEUE CONTENTS, for the allocation lookups
    output logic       [FILL_DEPTH-1:0]                  queue_valid_o,
    output logic       [FILL_DEPTH-1:0]                  queue_written_o,  // tag written
    output logic       [FILL_DEPTH-1:0][LINE_ADDR_W-1:0] queue_line_o,
    output logic       [FILL_DEPTH-1:0][      WAY_W-1:0] queue_way_o,
    output miss_wake_t [FILL_DEPTH-1:0]                  queue_wake_o,
    input  logic       [  LD_PIPES-1:0]                  join_i,           // load told to wait
    input  logic       [  LD_PIPES-1:0][     FILL_W-1:0] join_index_i,

    // TAG WRITTEN, the line enters post-grant hold
    output logic                         written_o,
    output logic       [LINE_ADDR_W-1:0] written_line_o,
    output logic       [      WAY_W-1:0] written_way_o,
    output logic       [    LOADS_W-1:0] written_loads_o,
    output logic                         written_drain_o,
    output logic       [    LOADS_W-1:0] written_joins_o,  // joins of this cycle
    output miss_wake_t                   written_wake_o,

    // WAKE
    output logic       fill_event_o,      // registered, waiting loads replay
    output miss_wake_t fill_event_mshr_o
);

  `include "lcr_assert.svh"

  localparam int unsigned FILL_CNT_W = $clog2(FILL_DEPTH + 1);

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_W-1:0]       way;
    lcr_mesi_e              state;
    logic [SINK_W-1:0]      sink;
    miss_wake_t             wake;
    logic [LOADS_W-1:0]     loads;
    logic                   drain_waiter;
  } fill_t;

  typedef struct packed {
    miss_idx_t             mshr;
    logic                  beat;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_ECC_W-1:0] ecc;
    logic                  corrupt;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
  } beat_t;

  function automatic logic [LOADS_W-1:0] add_loads(logic [LOADS_W-1:0] count, int unsigned more);
    return (32'(count) + more > 2 ** LOADS_W - 1) ? '1 : count + LOADS_W'(more);
  endfunction

  function automatic int unsigned joins_of(logic [LD_PIPES-1:0] joins,
                                           logic [LD_PIPES-1:0][FILL_W-1:0] indices,
                                           logic [FILL_W-1:0] index);
    int unsigned count;
    count = 0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (joins[pipe] && indices[pipe] == index) begin
        count++;
      end
    end
    return count;
  endfunction

  logic g1_valid_q;
  logic g1_read_pending_q;
  beat_t g1_q;

  logic [FILL_DEPTH-1:0] fill_valid_q;
  logic [FILL_DEPTH-1:0] fill_issued_q;
  logic [FILL_DEPTH-1:0] fill_written_q;
  logic [FILL_DEPTH-1:0] fill_mark_q;  // passes again as a repair of its set
  fill_t fill_q[FILL_DEPTH];
  logic [FILL_W-1:0] fill_tail_q;
  logic [FILL_W-1:0] fill_issue_q;
  logic [FILL_W-1:0] fill_done_q;
  logic [FILL_W-1:0] fill_head_q;
  logic [FILL_CNT_W-1:0] fill_count_q;

  logic fill_event_q;
  miss_wake_t fill_event_mshr_q;

  // GRANT BEATS
  // A beat waits in G1 while the victim of its MSHR is still being read, so a very fast grant
  // cannot overwrite dirty data. At the stated L2 latency it never waits. The last beat never
  // waits, because the first one did, so the MSHR is freed when the last beat is accepted and G1
  // keeps its own copy of the set and way.
  logic g1_stall;
  logic g1_write;
  logic gnt_fire;
  logic gnt_last;

  assign g1_stall = g1_valid_q && g1_read_pending_q;
  assign g1_write = g1_valid_q && !g1_stall;
  assign gnt_ready_o = link_up_i && !g1_stall && 32'(fill_count_q) + 1 <= FILL_DEPTH;
  assign gnt_fire = gnt_valid_i && gnt_ready_o;
  assign gnt_last = gnt_fire && gnt_i.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g1_read_pending_q <= 1'b0;
    end else if (!g1_stall) begin
      g1_valid_q <= gnt_fire;
      g1_read_pending_q <= gnt_fire && gnt_read_pending_i &&
          !(victim_read_done_i && victim_read_mshr_i == gnt_entry_i);
    end else if (victim_read_done_i && victim_read_mshr_i == g1_q.mshr) begin
      g1_read_pending_q <= 1'b0;
    end
  end

  // Beat payload left unreset, g1_valid_q guards it
  always_ff @(posedge clk_i) begin
    if (gnt_fire) begin
      g1_q.mshr <= gnt_entry_i;
      g1_q.beat <= gnt_i.beat;
      g1_q.data <= gnt_i.data;
      g1_q.ecc <= gnt_i.ecc;
      g1_q.corrupt <= gnt_i.corrupt;
      g1_q.set <= gnt_line_i[SET_W-1:0];
      g1_q.way <= gnt_way_i;
    end
  end

  // A corrupt beat is stored with check bits that always decode as uncorrectable.
  assign fill_wr_valid_o = g1_write;
  assign fill_wr_set_o   = g1_q.set;
  assign fill_wr_way_o   = g1_q.way;
  assign fill_wr_beat_o  = g1_q.beat;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fill_word
    assign fill_wr_data_o[bank] = {
      g1_q.ecc[bank*WORD_ECC_W+:WORD_ECC_W] ^ (g1_q.corrupt ? lcr_ecc_pkg::ECC72_POISON_CHECK : '0),
      g1_q.data[bank*XLEN+:XLEN]
    };
  end

  // FILL QUEUE
  // An entry is pushed when the last beat is accepted, writes its tag row through the control pipe, wakes
  // its loads and then sends the grant-ack. A line in the queue is still reserved and still
  // joined by secondary misses until its tag is written.
  fill_t fill_new;
  logic  gack_fire;

  always_comb begin
    fill_new.line = gnt_line_i;
    fill_new.way  = gnt_way_i;
    case (gnt_i.op)
      GNT_E:   fill_new.state = MESI_E;
      GNT_M:   fill_new.state = MESI_M;
      default: fill_new.state = MESI_S;
    endcase
    fill_new.sink = gnt_i.sink;
    fill_new.wake = gnt_wake_i;
    fill_new.loads = gnt_loads_i;
    fill_new.drain_waiter = gnt_drain_i;
  end

  assign fill_valid_o = fill_valid_q[fill_issue_q] && !fill_issued_q[fill_issue_q];
  assign fill_line_o = fill_q[fill_issue_q].line;
  assign fill_way_o = fill_q[fill_issue_q].way;
  assign fill_state_o = fill_q[fill_issue_q].state;
  assign fill_repair_o = fill_mark_q[fill_issue_q];

  assign gack_valid_o = link_up_i && fill_valid_q[fill_head_q] && fill_written_q[fill_head_q];
  assign gack_o.sink = fill_q[fill_head_q].sink;
  assign gack_fire = gack_valid_o && gack_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q   <= '0;
      fill_issued_q  <= '0;
      fill_written_q <= '0;
      fill_mark_q    <= '0;
      fill_tail_q    <= '0;
      fill_issue_q   <= '0;
      fill_done_q    <= '0;
      fill_head_q    <= '0;
      fill_count_q   <= '0;
    end else begin
      if (gnt_last) begin
        fill_valid_q[fill_tail_q]   <= 1'b1;
        fill_issued_q[fill_tail_q]  <= 1'b0;
        fill_written_q[fill_tail_q] <= 1'b0;
        fill_mark_q[fill_tail_q]    <= 1'b0;
        fill_tail_q                 <= fill_tail_q + FILL_W'(1);
      end
      if (fill_valid_o && fill_ready_i) begin
        fill_issued_q[fill_issue_q] <= 1'b1;
        fill_issue_q <= fill_issue_q + FILL_W'(1);
      end
      if (fill_done_i) begin
        fill_written_q[fill_done_q] <= 1'b1;
        fill_mark_q[fill_done_q] <= 1'b0;
        fill_done_q <= fill_done_q + FILL_W'(1);
      end
      // The issue pointer goes back to the fill that passes, and the fills behind it, dropped in
      // C1, are sent again after it.
      if (fill_pass_i) begin
        fill_mark_q[fill_done_q] <= 1'b1;
        fill_issue_q <= fill_done_q;
        for (int index = 0; index < FILL_DEPTH; index++) begin
          if (!fill_written_q[index]) begin
            fill_issued_q[index] <= 1'b0;
          end
        end
      end
      if (gack_fire) begin
        fill_valid_q[fill_head_q] <= 1'b0;
        fill_head_q <= fill_head_q + FILL_W'(1);
      end
      fill_count_q <= fill_count_q + FILL_CNT_W'(gnt_last) - FILL_CNT_W'(gack_fire);
    end
  end

  // Fill payloads left unreset, fill_valid_q guards them
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < FILL_DEPTH; index++) begin
      if (gnt_last && fill_tail_q == FILL_W'(index)) begin
        fill_q[index] <= fill_new;
      end
      if (joins_of(join_i, join_index_i, FILL_W'(index)) != 0) begin
        fill_q[index].loads <=
            add_loads(fill_q[index].loads, joins_of(join_i, join_index_i, FILL_W'(index)));
      end
    end
  end

  for (genvar index = 0; index < FILL_DEPTH; index++) begin : g_queue
    assign queue_line_o[index] = fill_q[index].line;
    assign queue_way_o[index]  = fill_q[index].way;
    assign queue_wake_o[index] = fill_q[index].wake;
  end

  assign queue_valid_o = fill_valid_q;
  assign queue_written_o = fill_written_q;

  // TAG WRITTEN
  // Every entry has its allocating load or drain as a waiter, so every fill makes a hold.
  assign written_o = fill_done_i &&
      (fill_q[fill_done_q].loads != '0 || fill_q[fill_done_q].drain_waiter);
  assign written_line_o = fill_q[fill_done_q].line;
  assign written_way_o = fill_q[fill_done_q].way;
  assign written_loads_o = fill_q[fill_done_q].loads;
  assign written_drain_o = fill_q[fill_done_q].drain_waiter;
  assign written_joins_o = add_loads('0, joins_of(join_i, join_index_i, fill_done_q));
  assign written_wake_o = fill_q[fill_done_q].wake;

  // WAKE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_event_q <= 1'b0;
      fill_event_mshr_q <= '0;
    end else begin
      fill_event_q <= fill_done_i;
      fill_event_mshr_q <= fill_q[fill_done_q].wake;
    end
  end

  assign fill_event_o = fill_event_q;
  assign fill_event_mshr_o = fill_event_mshr_q;

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_gack, gack_valid_o, gack_ready_i, gack_o)
  // The L2 drops a grant in flight across an LSU reset without ready, so the hold rule
  // applies only while the link is up.
  `LCR_ASSERT_HANDSHAKE(a_gnt_in, gnt_valid_i && link_up_i, gnt_ready_o, gnt_i)
  `LCR_ASSERT_KNOWN(a_valid_known, {gnt_ready_o, gack_valid_o, fill_wr_valid_o})
  `LCR_ASSERT(a_idle_in_link_reset, !link_up_i |-> !gnt_ready_o && !gack_valid_o)
  `LCR_ASSERT(a_last_beat_never_waits, g1_valid_q && g1_q.beat |-> !g1_read_pending_q)
  `LCR_ASSERT(a_fill_no_overflow, gnt_last |-> !fill_valid_q[fill_tail_q])
  `LCR_ASSERT(
      a_fill_done_in_order,
      fill_done_i |-> fill_valid_q[fill_done_q] && fill_issued_q[fill_done_q] && !fill_written_q[fill_done_q])
  `LCR_ASSERT(a_fill_count, 32'(fill_count_q) == $countones(fill_valid_q))
  `LCR_ASSERT(a_hold_for_every_fill, fill_done_i |-> written_o)
  `LCR_ASSERT(
      a_pass_is_oldest_unwritten,
      fill_pass_i |-> fill_valid_q[fill_done_q] && fill_issued_q[fill_done_q] && !fill_written_q[fill_done_q] && !fill_done_i && !(fill_valid_o && fill_ready_i))
  `LCR_COVER(c_grant_waits_for_victim, g1_stall)

endmodule
