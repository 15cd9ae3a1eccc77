// Checks the macro-mapped RAM wrappers against a reference memory, random traffic.
module tb_htm_ram_map;

  logic clk = 1'b0;
  int   seed;
  int   cycles = 4000;
  int   checks = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  // SINGLE-PORT SHAPES
  // 2048x512 on 256x256 tiles, 2048x15 on one 2048x39, 300x40 with a short last row, 64x32 in flops
  tb_ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(512)
  ) u_sp_bank (
      .clk(clk),
      .checks(),
      .errors()
  );
  tb_ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(15)
  ) u_sp_link (
      .clk(clk),
      .checks(),
      .errors()
  );
  tb_ram_sp_check #(
      .DEPTH(300),
      .WIDTH(40)
  ) u_sp_odd (
      .clk(clk),
      .checks(),
      .errors()
  );
  tb_ram_sp_check #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flops (
      .clk(clk),
      .checks(),
      .errors()
  );

  // TWO-PORT SHAPES
  tb_ram_1r1w_check #(
      .DEPTH(2048),
      .WIDTH(15)
  ) u_tp_deep (
      .clk(clk),
      .checks(),
      .errors()
  );
  tb_ram_1r1w_check #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_tp_wide (
      .clk(clk),
      .checks(),
      .errors()
  );
  tb_ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(100)
  ) u_tp_flops (
      .clk(clk),
      .checks(),
      .errors()
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    repeat (cycles) @(posedge clk);
    #0.5;
    checks = u_sp_bank.checks + u_sp_link.checks + u_sp_odd.checks + u_sp_flops.checks +
             u_tp_deep.checks + u_tp_wide.checks + u_tp_flops.checks;
    errors = u_sp_bank.errors + u_sp_link.errors + u_sp_odd.errors + u_sp_flops.errors +
             u_tp_deep.errors + u_tp_wide.errors + u_tp_flops.errors;
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
