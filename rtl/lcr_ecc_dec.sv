// Hsiao SECDED decoder with single-error correction.
module lcr_ecc_dec
  import lcr_ecc_pkg::*;
#(
    parameter  int unsigned DATA_W  = ECC72_DATA_W,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [CHECK_W-1:0] syndrome_o,
    output logic [ DATA_W-1:0] data_o,
    output logic [CHECK_W-1:0] check_o,
    output logic               single_error_o,  // corrected
    output logic               double_error_o   // uncorrectable
);

  `include "lcr_assert.svh"

  logic [CHECK_W-1:0] check_expected;
  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;

  // SYNDROME
  lcr_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_expected)
  );

  assign syndrome_o = check_expected ^ check_i;

  // COLUMN MATCH
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_data_match
    localparam ecc_column_t COLUMN =
        (DATA_W == ECC72_DATA_W) ? ECC72_COLUMN[bit_index] : ECC51_COLUMN[bit_index];
    assign data_flip[bit_index] = syndrome_o == COLUMN[CHECK_W-1:0];
  end

  for (genvar bit_index = 0; bit_index < CHECK_W; bit_index++) begin : g_check_match
    assign check_flip[bit_index] = syndrome_o == CHECK_W'(1 << bit_index);
  end

  // CORRECTION
  assign data_o         = data_i ^ data_flip;
  assign check_o        = check_i ^ check_flip;
  assign single_error_o = |{data_flip, check_flip};

  // Any nonzero syndrome that is not a column is flagged, odd ones from three or more flips too.
  assign double_error_o = |syndrome_o && !single_error_o;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic known;

  assign known = !$isunknown(syndrome_o);

  always_comb begin
    `LCR_ASSERT_I(a_one_flip, !known || $onehot0({data_flip, check_flip}))
    `LCR_ASSERT_I(a_single_odd, !known || !single_error_o || ^syndrome_o)
    `LCR_ASSERT_I(a_even_double, !known || ^syndrome_o || syndrome_o == '0 || double_error_o)
  end
`endif

endmodule
