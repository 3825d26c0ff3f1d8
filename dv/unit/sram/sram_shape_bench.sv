// Drives random traffic into one RAM shape and checks it against an array.
module sram_shape_bench #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 72,
    parameter int unsigned OPS   = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;
  localparam int unsigned IDLE_TAIL = 4;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  logic  req;
  logic  we;
  addr_t addr;
  word_t wdata;
  word_t rdata;

  // DEVICE UNDER TEST
  lcr_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // REFERENCE
  word_t       model          [DEPTH];
  word_t       expected;
  logic        expected_valid;
  int unsigned checks;
  int unsigned errors;

  function automatic word_t random_word();
    word_t word = '0;
    repeat (CHUNKS) word = word_t'({word, $urandom});
    return word;
  endfunction

  // Compares the read port with the last read, then drives the next operation.
  // The read port must hold its value through writes and idle cycles.
  task automatic step(logic next_req, logic next_we, addr_t next_addr, word_t next_wdata);
    @(negedge clk_i);
    if (expected_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    req   = next_req;
    we    = next_we;
    addr  = next_addr;
    wdata = next_wdata;
    if (next_req && next_we) begin
      model[next_addr] = next_wdata;
    end else if (next_req) begin
      expected       = model[next_addr];
      expected_valid = 1'b1;
    end
  endtask

  // SEQUENCE
  initial begin
    addr_t last_addr;
    addr_t pick;
    logic  write;

    done_o         = 1'b0;
    checks         = 0;
    errors         = 0;
    req            = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected       = '0;
    expected_valid = 1'b0;
    last_addr      = '0;

    // Fill every row, so each later read has a known value
    for (int unsigned row = 0; row < DEPTH; row++) begin
      step(1'b1, 1'b1, addr_t'(row), random_word());
    end

    // Mixed traffic, with one op in four on the previous address
    for (int unsigned op = 0; op < OPS; op++) begin
      pick  = ($urandom_range(3) == 0) ? last_addr : addr_t'($urandom_range(DEPTH - 1));
      write = $urandom_range(1) == 1;
      if ($urandom_range(4) == 0) begin
        step(1'b0, $urandom_range(1) == 1, addr_t'($urandom), random_word());
      end else begin
        step(1'b1, write, pick, random_word());
        last_addr = pick;
      end
    end

    // Idle tail checks that the last read holds
    repeat (IDLE_TAIL) step(1'b0, 1'b0, '0, '0);

    checks_o = checks;
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
