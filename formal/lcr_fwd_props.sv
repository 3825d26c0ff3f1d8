// Youngest-older-store and partial-overlap properties of the store queue forwarding search.
module lcr_fwd_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [SQ_DEPTH-1:0]                  cand_i,
    input logic         [SQ_DEPTH-1:0]                  fwd_ok_i,
    input logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line_i,
    input logic         [SQ_DEPTH-1:0][ LINE_BYTES-1:0] mask_i,
    input logic         [SQ_DEPTH-1:0]                  high_valid_i,
    input logic         [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line_i,
    input logic         [SQ_DEPTH-1:0][     XLEN/8-1:0] high_mask_i,
    input logic         [SQ_DEPTH-1:0]                  poison_i,
    input sq_idx_t                                      head_i,
    input logic         [SQ_DEPTH-1:0]                  above_head_i,
    input lcr_fwd_req_t                                 req_i,
    input lcr_fwd_rsp_t                                 rsp_o
);

  // LOAD BYTES
  // Only a load that lies in one line is checked. The halves of a split load are not.
  logic [LINE_ADDR_W-1:0] load_line;
  logic [ LINE_BYTES-1:0] load_mask;
  logic [            7:0] size_mask;
  logic [            6:0] load_end;
  logic                   plain;

  always_comb begin
    case (req_i.size)
      SIZE_B:  size_mask = 8'h01;
      SIZE_H:  size_mask = 8'h03;
      SIZE_W:  size_mask = 8'h0f;
      default: size_mask = 8'hff;
    endcase
  end

  assign load_line = req_i.paddr[PA_W-1:LINE_OFF_W];
  assign load_mask = access_line_mask(req_i.paddr[LINE_OFF_W-1:0], req_i.size);
  assign load_end  = 7'(req_i.paddr[LINE_OFF_W-1:0]) + 7'($countones(size_mask));
  assign plain     = req_i.line_mask == load_mask && load_end <= 7'(LINE_BYTES);

  // REFERENCE ANSWER
  // A store is older than the load when its distance from the head is below that of the load's tail. Of the
  // older stores that write a byte of the load, the one farthest from the head answers: it forwards when it
  // holds every byte of the load and its data, and the load replays otherwise.
  // Distances are taken around the ring, which need not be a power of two.
  typedef logic [SQ_IDX_W-1:0] distance_t;

  function automatic distance_t ring_distance(sq_idx_t from, sq_idx_t to);
    return to >= from ? distance_t'(to - from) : distance_t'(32'(to) + SQ_DEPTH - 32'(from));
  endfunction

  distance_t                   tail_distance;
  logic         [SQ_DEPTH-1:0] older;
  logic                        found;
  sq_idx_t                     youngest;
  distance_t                   youngest_distance;
  logic                        youngest_covers;
  lcr_fwd_rsp_t                expected;

  assign tail_distance = ring_distance(head_i, req_i.sq_tail);

  always_comb begin
    found             = 1'b0;
    youngest          = '0;
    youngest_distance = '0;
    youngest_covers   = 1'b0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      logic [LINE_BYTES-1:0] bytes;
      distance_t distance;
      bytes = (line_i[e] == load_line ? mask_i[e] : '0) |
          (high_valid_i[e] && high_line_i[e] == load_line ? LINE_BYTES'(high_mask_i[e]) : '0);
      distance = ring_distance(head_i, sq_idx_t'(e));
      older[e] = cand_i[e] && |(bytes & load_mask) && distance < tail_distance;
      if (older[e] && (!found || distance > youngest_distance)) begin
        found             = 1'b1;
        youngest          = sq_idx_t'(e);
        youngest_distance = distance;
        youngest_covers   = (load_mask & ~bytes) == '0;
      end
    end
    expected = '0;
    if (req_i.valid && found) begin
      expected.wait_idx = youngest;
      if (fwd_ok_i[youngest] && youngest_covers) begin
        expected.mask   = size_mask;
        expected.poison = poison_i[youngest];
      end else begin
        expected.replay = 1'b1;
      end
    end
  end

  // The answer comes a cycle after the search.
  logic         checked_q;
  lcr_fwd_rsp_t expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q  <= 1'b0;
      expected_q <= '0;
    end else begin
      checked_q  <= plain;
      expected_q <= expected;
    end
  end

`ifdef FORMAL
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == reset_seen_q);

  // The store queue registers the head compare, and a split store's halves lie in two lines.
  for (genvar e = 0; e < SQ_DEPTH; e++) begin : g_entry
    m_above_head :
    assume property (@(posedge clk_i) above_head_i[e] == (sq_idx_t'(e) >= head_i));
    m_halves_apart :
    assume property (@(posedge clk_i) !high_valid_i[e] || high_line_i[e] != line_i[e]);
  end
  m_plain :
  assume property (@(posedge clk_i) plain);
`endif

  // PROPERTIES
  // The answer names the youngest older store that writes a byte of the load, forwards only when that store
  // holds every byte and its data, and replays on any other overlap.
  a_fwd_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !checked_q || rsp_o == expected_q);

  // COVERS
  logic [SQ_DEPTH-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) older_q <= '0;
    else older_q <= older & {SQ_DEPTH{req_i.valid}};
  end

  c_forward_past_older :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_o.mask && $countones(older_q) > 1);
  c_partial_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.replay && $countones(older_q) > 1);
  c_wrapped_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_o.mask && older_q[0] && older_q[SQ_DEPTH-1]);

endmodule
