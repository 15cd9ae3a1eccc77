// Drives one single-port wrapper at random and compares every read with a reference array.
module tb_ram_sp_check #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  logic clk,
    output int   checks,
    output int   errors
);

  localparam ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  htm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem          [DEPTH];
  bit               ref_known        [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_known = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // Inputs change on the falling edge, the reference follows the rising edge. The word is checked
  // only in the cycle after its read, because the macros drive unknown data after any other cycle.
  always @(negedge clk) begin
    en    <= ($urandom_range(3) != 0);
    we    <= $urandom_range(1);
    addr  <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

  always @(posedge clk) begin
    if (expect_known) begin
      checks <= checks + 1;
      if (rdata !== expect_data) begin
        errors <= errors + 1;
        $error("%m: read %h, expected %h", rdata, expect_data);
      end
    end
    if (en && we) begin
      ref_mem[addr]   <= wdata;
      ref_known[addr] <= 1'b1;
    end
    expect_data  <= ref_mem[addr];
    expect_known <= en && !we && ref_known[addr];
  end

endmodule
