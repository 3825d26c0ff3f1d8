// Single-port synchronous RAM, held in flops or tiled onto ASAP7 macros.
module lcr_sram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "lcr_assert.svh"

`ifdef LCR_ASAP7
  localparam int unsigned FLOP_MAX_BITS = 4096;  // larger arrays go to macros
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  logic read;

  assign read = req_i && !we_i;

`ifndef LCR_SYNTHESIS
  // Stuck bits for tests, set by hierarchical assignment from the testbench. The macro build
  // reads none of them.
  /* verilator lint_off UNUSEDSIGNAL */
  bit              stuck_valid;
  bit [ADDR_W-1:0] stuck_row;
  bit [ WIDTH-1:0] stuck_mask;
  bit [ WIDTH-1:0] stuck_value;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    stuck_valid = 1'b0;
    stuck_row   = '0;
    stuck_mask  = '0;
    stuck_value = '0;
  end
`endif

  // FLOP ARRAY
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic [WIDTH-1:0] rdata_d;

    always_comb begin
      rdata_d = mem_q[addr_i];
`ifndef LCR_SYNTHESIS
      if (stuck_valid && stuck_row == addr_i) begin
        rdata_d = (rdata_d & ~stuck_mask) | (stuck_value & stuck_mask);
      end
`endif
    end

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (read) begin
        rdata_q <= rdata_d;
      end
    end

    assign rdata_o = rdata_q;
  end
`ifdef LCR_ASAP7

  // MACRO TILING
  if (USE_MACROS && DEPTH == 256 && WIDTH == 72) begin : g_data_bank
    // Bits 63:0 go to a 256x64 macro and bits 71:64 to the lower half of a 512x8
    // macro, with its top address bit tied low. Two macros of 860 um2 in all, with
    // 2,048 idle bits (10 percent), beat three 256x32 macros (1,032 um2, 24 idle
    // bits a word) and two 256x34 plus a 256x32 (1,075 um2).
    localparam int unsigned LOW_W = 64;

    fakeram_256x64 u_low (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[LOW_W-1:0]),
        .rd_out (rdata_o[LOW_W-1:0])
    );

    fakeram_512x8 u_high (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in({1'b0, addr_i}),
        .wd_in  (wdata_i[WIDTH-1:LOW_W]),
        .rd_out (rdata_o[WIDTH-1:LOW_W])
    );
  end else if (USE_MACROS && DEPTH == 64 && WIDTH == 408) begin : g_tag_row
    // One 64x256 macro, four 64x28 and two 64x20 fit the row with no idle bit. The
    // seven macros take 1,926 um2, against 3,035 um2 for two 64x256 that would
    // leave 104 bits of every row idle.
    localparam int unsigned WIDE_W = 256;
    localparam int unsigned MID_W = 28;
    localparam int unsigned MID_COUNT = 4;
    localparam int unsigned NARROW_W = 20;
    localparam int unsigned NARROW_COUNT = 2;
    localparam int unsigned NARROW_BASE = WIDE_W + MID_COUNT * MID_W;

    fakeram7_64x256 u_wide (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[WIDE_W-1:0]),
        .rd_out (rdata_o[WIDE_W-1:0])
    );

    for (genvar index = 0; index < MID_COUNT; index++) begin : g_mid
      localparam int unsigned LSB = WIDE_W + index * MID_W;

      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[LSB+:MID_W]),
          .rd_out (rdata_o[LSB+:MID_W])
      );
    end

    for (genvar index = 0; index < NARROW_COUNT; index++) begin : g_narrow
      localparam int unsigned LSB = NARROW_BASE + index * NARROW_W;

      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[LSB+:NARROW_W]),
          .rd_out (rdata_o[LSB+:NARROW_W])
      );
    end
  end else if (USE_MACROS) begin : g_grid
    // Any other shape is tiled onto 256x32 macros, in columns for width and in
    // rows for depth. The row of the last read steers the output, so the data
    // holds between reads as in a single macro.
    localparam int unsigned TILE_DEPTH = 256;
    localparam int unsigned TILE_WIDTH = 32;
    localparam int unsigned TILE_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;

    logic [ROW_W+TILE_ADDR_W-1:0] addr_wide;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] rdata_row[ROWS];

    assign addr_wide  = (ROW_W + TILE_ADDR_W)'(addr_i);
    assign row        = addr_wide[TILE_ADDR_W+:ROW_W];
    assign tile_addr  = addr_wide[TILE_ADDR_W-1:0];
    assign wdata_wide = WIDE_W'(wdata_i);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic select;

      assign select = req_i && row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_row[row_index][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Left unreset because it steers data only after the read that sets it.
    always_ff @(posedge clk_i) begin
      if (read) begin
        row_q <= row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last column are never read.
    logic [WIDE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rdata_wide = rdata_row[row_q];
    assign rdata_o    = rdata_wide[WIDTH-1:0];
  end
`endif

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_req_known, req_i, clk_i, 1'b1)
  `LCR_ASSERT(a_control_known, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `LCR_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)
  `LCR_COVER(c_write, req_i && we_i, clk_i, 1'b1)
  `LCR_COVER(c_read_after_write, req_i && we_i ##1 read, clk_i, 1'b1)

endmodule
