// Cycle limit of a test run, bound into the top of every testbench by the test flow.
module htm_tb_watchdog (
    input logic clk
);

  // The testbench's own watchdog, where it has one, reads the same +max_cycles and reports
  // first, so this one waits a little longer.
  localparam longint Margin = 1000;

  longint limit;
  longint cycles = 0;

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) begin
      $display("WATCHDOG: no +max_cycles given");
      $fatal(1, "watchdog");
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == limit + Margin) begin
      $display("WATCHDOG: run stopped after %0d cycles, limit %0d", cycles, limit);
      $fatal(1, "watchdog");
    end
  end

  final $display("watchdog: %0d cycles of %0d", cycles, limit);

endmodule

bind `HTM_TB_TOP htm_tb_watchdog u_flow_watchdog (.clk(clk));
