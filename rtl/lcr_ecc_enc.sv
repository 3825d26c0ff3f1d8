// Hsiao SECDED check-bit encoder.
module lcr_ecc_enc
  import lcr_ecc_pkg::*;
#(
    parameter  int unsigned DATA_W  = ECC72_DATA_W,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  `include "lcr_assert.svh"

  if (DATA_W != ECC72_DATA_W && DATA_W != ECC51_DATA_W) begin : g_bad_width
    $error("lcr_ecc_enc: no code table for DATA_W %0d", DATA_W);
  end

  // PARITY TREES
  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    localparam ecc_row_t ROW_MASK = (DATA_W == ECC72_DATA_W) ? ECC72_ROW[row] : ECC51_ROW[row];
    assign check_o[row] = ^(data_i & ROW_MASK[DATA_W-1:0]);
  end

  // ASSERTIONS
  // Every column has odd weight, so the check bits and data bits have equal parity.
  always_comb begin
    `LCR_ASSERT_I(a_check_parity, $isunknown(data_i) || ^check_o == ^data_i)
  end

endmodule
