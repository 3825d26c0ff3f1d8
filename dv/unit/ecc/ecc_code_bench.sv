// Checks the encoder and decoder of one SECDED code width.
module ecc_code_bench
  import lcr_ecc_pkg::*;
#(
    parameter int unsigned DATA_W     = 64,
    parameter int unsigned WORDS      = 300,
    parameter int unsigned PAIR_WORDS = 4,    // words that get every double flip
    parameter int unsigned DOUBLES    = 16,   // random double flips on the other words
    parameter int unsigned TRIPLES    = 8
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned CHECK_W = ecc_check_w(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned POSITION_W = $clog2(CODE_W);

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [CODE_W-1:0] code_t;  // {check, data}
  typedef logic [POSITION_W-1:0] position_t;

  data_t enc_data;
  check_t enc_check;
  data_t dec_data_in;
  check_t dec_check_in;
  check_t syndrome;
  data_t dec_data_out;
  check_t dec_check_out;
  logic single_error;
  logic double_error;
  logic [1:0] flags;  // {single, double}
  code_t decoded;

  localparam logic [1:0] FLAGS_CLEAN = 2'b00;
  localparam logic [1:0] FLAGS_SINGLE = 2'b10;
  localparam logic [1:0] FLAGS_DOUBLE = 2'b01;

  // DEVICES UNDER TEST
  lcr_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  lcr_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i        (dec_data_in),
      .check_i       (dec_check_in),
      .syndrome_o    (syndrome),
      .data_o        (dec_data_out),
      .check_o       (dec_check_out),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  assign flags   = {single_error, double_error};
  assign decoded = {dec_check_out, dec_data_out};

  // REFERENCE MODEL
  // Columns are read one at a time from the table, while the RTL works on rows.
  function automatic check_t column_of(int unsigned position);
    if (position >= DATA_W) begin
      return check_t'(1) << (position - DATA_W);
    end
    return check_t'((DATA_W == ECC72_DATA_W) ? ECC72_COLUMN[position] : ECC51_COLUMN[position]);
  endfunction

  function automatic check_t reference_check(data_t data);
    check_t check = '0;
    for (int unsigned position = 0; position < DATA_W; position++) begin
      if (data[position]) begin
        check ^= column_of(position);
      end
    end
    return check;
  endfunction

  function automatic data_t random_data();
    return data_t'({$urandom, $urandom});
  endfunction

  // CHECKING
  int unsigned checks;
  int unsigned errors;

  task automatic expect_equal(string what, logic [CODE_W-1:0] actual, logic [CODE_W-1:0] wanted);
    checks++;
    if (actual !== wanted) begin
      errors++;
      $error("ecc%0d %s: got %h, expected %h", CODE_W, what, actual, wanted);
    end
  endtask

  // One decode per cycle, applied on the falling edge and checked on the rising edge
  task automatic decode(code_t code);
    @(negedge clk_i);
    dec_data_in  = code[DATA_W-1:0];
    dec_check_in = code[CODE_W-1:DATA_W];
    @(posedge clk_i);
  endtask

  task automatic check_clean(data_t data, check_t check);
    decode({check, data});
    expect_equal("clean syndrome", CODE_W'(syndrome), '0);
    expect_equal("clean flags", CODE_W'(flags), CODE_W'(FLAGS_CLEAN));
    expect_equal("clean word", decoded, {check, data});
  endtask

  task automatic check_single(data_t data, check_t check, int unsigned position);
    string name;
    name = $sformatf("single %0d", position);
    decode({check, data} ^ (code_t'(1) << position));
    expect_equal({name, " syndrome"}, CODE_W'(syndrome), CODE_W'(column_of(position)));
    expect_equal({name, " flags"}, CODE_W'(flags), CODE_W'(FLAGS_SINGLE));
    expect_equal({name, " word"}, decoded, {check, data});
  endtask

  // A double error must pass the word through untouched
  task automatic check_double(data_t data, check_t check, int unsigned first, int unsigned second);
    string  name;
    code_t  corrupt;
    check_t expected;
    name     = $sformatf("double %0d,%0d", first, second);
    corrupt  = {check, data} ^ (code_t'(1) << first) ^ (code_t'(1) << second);
    expected = column_of(first) ^ column_of(second);
    decode(corrupt);
    expect_equal({name, " syndrome"}, CODE_W'(syndrome), CODE_W'(expected));
    expect_equal({name, " flags"}, CODE_W'(flags), CODE_W'(FLAGS_DOUBLE));
    expect_equal({name, " word"}, decoded, corrupt);
  endtask

  // Three flips give an odd syndrome. Where it equals a column the miscorrection is
  // unavoidable, and every other syndrome must be flagged uncorrectable.
  task automatic check_triple(data_t data, check_t check);
    code_t     flips;
    check_t    expected;
    logic      aliases;
    position_t position;

    flips = '0;
    repeat (3) begin
      do position = position_t'($urandom_range(CODE_W - 1)); while (flips[position]);
      flips[position] = 1'b1;
    end

    expected = '0;
    aliases  = 1'b0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      if (flips[index]) begin
        expected ^= column_of(index);
      end
    end
    for (int unsigned index = 0; index < CODE_W; index++) begin
      aliases |= column_of(index) == expected;
    end

    decode({check, data} ^ flips);
    expect_equal("triple syndrome", CODE_W'(syndrome), CODE_W'(expected));
    expect_equal("triple flags", CODE_W'(flags), CODE_W'(aliases ? FLAGS_SINGLE : FLAGS_DOUBLE));
  endtask

  task automatic check_poison(data_t data, check_t check);
    if (DATA_W == ECC72_DATA_W) begin
      decode({check ^ check_t'(ECC72_POISON_CHECK), data});
      expect_equal("poison syndrome", CODE_W'(syndrome), CODE_W'(ECC72_POISON_CHECK));
      expect_equal("poison flags", CODE_W'(flags), CODE_W'(FLAGS_DOUBLE));
    end
  endtask

  // TABLE PROPERTIES
  // Hsiao columns are odd, of weight three or more, and distinct, and the row
  // weights differ by at most one. The row table must agree with the columns.
  task automatic check_table();
    int unsigned row_weight [CHECK_W];
    ecc_row_t    row;
    check_t      column;
    int unsigned weight_min;
    int unsigned weight_max;

    for (int unsigned first = 0; first < DATA_W; first++) begin
      column = column_of(first);
      checks++;
      if ($countones(column) % 2 != 1 || $countones(column) < 3) begin
        errors++;
        $error("ecc%0d column %0d has weight %0d", CODE_W, first, $countones(column));
      end
      for (int unsigned second = first + 1; second < CODE_W; second++) begin
        checks++;
        if (column == column_of(second)) begin
          errors++;
          $error("ecc%0d columns %0d and %0d are equal", CODE_W, first, second);
        end
      end
    end

    weight_min = DATA_W;
    weight_max = 0;
    for (int unsigned index = 0; index < CHECK_W; index++) begin
      row = (DATA_W == ECC72_DATA_W) ? ECC72_ROW[index] : ECC51_ROW[index];
      row_weight[index] = 0;
      for (int unsigned position = 0; position < DATA_W; position++) begin
        column = column_of(position);
        row_weight[index] += 32'(column[index]);
        expect_equal($sformatf("row %0d bit %0d", index, position), CODE_W'(row[position]),
                     CODE_W'(column[index]));
      end
      weight_min = (row_weight[index] < weight_min) ? row_weight[index] : weight_min;
      weight_max = (row_weight[index] > weight_max) ? row_weight[index] : weight_max;
    end
    checks++;
    if (weight_max - weight_min > 1) begin
      errors++;
      $error("ecc%0d row weights range from %0d to %0d", CODE_W, weight_min, weight_max);
    end

    if (DATA_W == ECC72_DATA_W) begin
      checks++;
      if (ECC72_POISON_CHECK == '0 || $countones(ECC72_POISON_CHECK) % 2 != 0) begin
        errors++;
        $error("poison pattern must be even and nonzero");
      end
    end
  endtask

  // SEQUENCE
  initial begin
    data_t data;
    check_t check;
    int unsigned first;
    int unsigned second;

    done_o = 1'b0;
    checks = 0;
    errors = 0;
    enc_data = '0;
    dec_data_in = '0;
    dec_check_in = '0;

    check_table();

    for (int unsigned word = 0; word < WORDS; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_data();
      endcase

      @(negedge clk_i);
      enc_data = data;
      @(posedge clk_i);
      check = enc_check;
      expect_equal("encode", CODE_W'(check), CODE_W'(reference_check(data)));

      check_clean(data, check);

      for (int unsigned position = 0; position < CODE_W; position++) begin
        check_single(data, check, position);
      end

      if (word < PAIR_WORDS) begin
        for (first = 0; first < CODE_W; first++) begin
          for (second = first + 1; second < CODE_W; second++) begin
            check_double(data, check, first, second);
          end
        end
      end else begin
        repeat (DOUBLES) begin
          first  = $urandom_range(CODE_W - 1);
          second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
          check_double(data, check, first, second);
        end
      end

      repeat (TRIPLES) check_triple(data, check);

      check_poison(data, check);
    end

    checks_o = checks;
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
