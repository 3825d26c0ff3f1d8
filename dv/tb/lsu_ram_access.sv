// Changes to the cache arrays for the ECC tests, through the RAM simulation model's test access.
module lsu_ram_access
  import lcr_pkg::*;
(
    input logic clk_i
);

  localparam int DATA_RAM_NUM = BANKS * SUBBANKS;
  localparam int TAG_COPIES = 3;

  typedef enum int {
    RAM_READ,
    RAM_FLIP,
    RAM_STICK,
    RAM_UNSTICK
  } ram_op_e;

  // REQUEST
  // Generate indices must be constants, so a request is posted here and carried out between
  // edges by the block of its RAM.
  bit                      request = 0;
  ram_op_e                 op;
  bit                      is_tag;
  int                      index;
  int                      row;
  logic    [TAG_ROW_W-1:0] mask;
  logic    [TAG_ROW_W-1:0] value;
  logic    [TAG_ROW_W-1:0] word;

`ifndef LCR_GATES
  for (genvar r = 0; r < DATA_RAM_NUM; r++) begin : g_data
    always @(negedge clk_i) begin
      if (request && !is_tag && index == r) begin
        case (op)
          RAM_FLIP:
          tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.g_flops.mem_q[row] ^= mask[WORD_CW_W-1:0];
          RAM_STICK: begin
            tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.stuck_row   = row;
            tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.stuck_mask  = mask[WORD_CW_W-1:0];
            tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.stuck_value = value[WORD_CW_W-1:0];
            tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.stuck_valid = 1;
          end
          RAM_UNSTICK: tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.stuck_valid = 0;
          default: ;
        endcase
        word = TAG_ROW_W'(tb_lsu.u_dut.u_dc.u_data.g_ram[r].u_ram.g_flops.mem_q[row]);
        request = 0;
      end
    end
  end

  for (genvar c = 0; c < TAG_COPIES; c++) begin : g_tag
    always @(negedge clk_i) begin
      if (request && is_tag && index == c) begin
        if (op == RAM_FLIP) tb_lsu.u_dut.u_dc.u_tag.g_copy[c].u_ram.g_flops.mem_q[row] ^= mask;
        word = TAG_ROW_W'(tb_lsu.u_dut.u_dc.u_tag.g_copy[c].u_ram.g_flops.mem_q[row]);
        request = 0;
      end
    end
  end
`else
  // A flat netlist has no RAM wrapper to reach, so a test that asks for one fails.
  always @(negedge clk_i) begin
    if (request) begin
      $error("[%m] the cache arrays have no test access in the netlist");
      word = '0;
      request = 0;
    end
  end
`endif

  task automatic run(input bit tag_array, input int ram, input int ram_row, input ram_op_e ram_op,
                     input logic [TAG_ROW_W-1:0] bits, input logic [TAG_ROW_W-1:0] stuck_bits,
                     output logic [TAG_ROW_W-1:0] contents);
    is_tag = tag_array;
    index = ram;
    row = ram_row;
    op = ram_op;
    mask = bits;
    value = stuck_bits;
    request = 1;
    wait (!request);
    contents = word;
  endtask

  // Data RAMs, by bank and sub-bank as 4 * bank + sub-bank
  task automatic flip_data(input int ram, input int ram_row, input logic [TAG_ROW_W-1:0] bits);
    logic [TAG_ROW_W-1:0] unused;
    run(0, ram, ram_row, RAM_FLIP, bits, '0, unused);
  endtask

  task automatic read_data(input int ram, input int ram_row, output logic [TAG_ROW_W-1:0] contents);
    run(0, ram, ram_row, RAM_READ, '0, '0, contents);
  endtask

  task automatic stick_data(input int ram, input int ram_row, input logic [TAG_ROW_W-1:0] bits,
                            input logic [TAG_ROW_W-1:0] stuck_bits);
    logic [TAG_ROW_W-1:0] unused;
    run(0, ram, ram_row, RAM_STICK, bits, stuck_bits, unused);
  endtask

  task automatic release_data(input int ram);
    logic [TAG_ROW_W-1:0] unused;
    run(0, ram, 0, RAM_UNSTICK, '0, '0, unused);
  endtask

  // Tag copies: load pipe 0, load pipe 1, control pipe
  task automatic flip_tag(input int copy, input int set, input logic [TAG_ROW_W-1:0] bits);
    logic [TAG_ROW_W-1:0] unused;
    run(1, copy, set, RAM_FLIP, bits, '0, unused);
  endtask

  task automatic read_tag(input int copy, input int set, output logic [TAG_ROW_W-1:0] contents);
    run(1, copy, set, RAM_READ, '0, '0, contents);
  endtask

endmodule
