// Drives one two-port wrapper at random and compares every read with a reference array.
module tb_ram_1r1w_check #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  logic clk,
    output int   checks,
    output int   errors
);

  localparam ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  htm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    checks  = 0;
    errors  = 0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
  end

  // Reads often hit the word being written, to check that the old word comes back. The word is
  // checked only in the cycle after its read, as in the single-port check.
  always @(negedge clk) begin
    wr_en   <= $urandom_range(1);
    rd_en   <= $urandom_range(1);
    wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wr_data <= random_word();
    rd_addr <= ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
  end

  always @(posedge clk) begin
    if (expect_known) begin
      checks <= checks + 1;
      if (rd_data !== expect_data) begin
        errors <= errors + 1;
        $error("%m: read %h, expected %h", rd_data, expect_data);
      end
    end
    if (wr_en) begin
      ref_mem[wr_addr]   <= wr_data;
      ref_known[wr_addr] <= 1'b1;
    end
    expect_data  <= ref_mem[rd_addr];
    expect_known <= rd_en && ref_known[rd_addr];
  end

endmodule
