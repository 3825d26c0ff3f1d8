// Log-depth adder with kept prefix levels.
module lcr_prefix_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  `include "lcr_assert.svh"

  localparam int unsigned LEVELS = $clog2(WIDTH);

  typedef logic [WIDTH-1:0] word_t;

  // Each level of the carry prefix is kept. Without the keeps synthesis folds the prefix into a ripple chain
  // wherever the path shows some slack, and the chain then fails after the next unrelated change.
  word_t generate_bits [LEVELS+1];
  word_t propagate_bits[LEVELS+1];
  word_t half_sum;

  assign half_sum = a_i ^ b_i;
  assign generate_bits[0] = (a_i & b_i) | {{(WIDTH - 1) {1'b0}}, carry_i && half_sum[0]};
  assign propagate_bits[0] = {half_sum[WIDTH-1:1], 1'b0};

  for (genvar level = 0; level < LEVELS; level++) begin : g_prefix
    localparam int unsigned SPAN = 1 << level;
    (* keep *)word_t generate_next;
    (* keep *)word_t propagate_next;

    assign generate_next = generate_bits[level] | (propagate_bits[level] & (generate_bits[level] << SPAN));
    assign propagate_next = propagate_bits[level] & (propagate_bits[level] << SPAN);
    assign generate_bits[level+1] = generate_next;
    assign propagate_bits[level+1] = propagate_next;
  end

  assign sum_o = half_sum ^ {generate_bits[LEVELS][WIDTH-2:0], carry_i};

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  always_comb begin
    if (!$isunknown({a_i, b_i, carry_i})) begin
      a_sum :
      assert final (sum_o == a_i + b_i + word_t'(carry_i))
      else $error("[%m] a_sum failed");
    end
  end
`endif

endmodule
