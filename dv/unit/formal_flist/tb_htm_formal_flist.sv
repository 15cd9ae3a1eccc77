// Random legal traffic through the free-list formal harness, with its concurrent checker bound.
module tb_htm_formal_flist;

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam int NumSrcs = NUM_OUTPUTS + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_BANKS-1:0] env_pop;
  logic [NumSrcs-1:0] env_free_start;
  logic [NumSrcs*CELL_W-1:0] env_free_cell;
  logic [CELL_W-1:0] track_cell;
  int seed;
  int cycles = 20000;
  int pops = 0;
  int frees = 0;
  int track_pops = 0;

  always #1 clk = ~clk;

  htm_formal_flist #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_pop       (env_pop),
      .env_free_start(env_free_start),
      .env_free_cell (env_free_cell),
      .track_cell    (track_cell)
  );

  // STIMULUS
  // Phases alternate between filling and draining so that both empty and full banks occur.
  int pop_pct;
  int free_pct;

  task automatic drive();
    for (int b = 0; b < NUM_BANKS; b++) env_pop[b] = ($urandom % 100) < pop_pct;
    for (int s = 0; s < NumSrcs; s++) begin
      env_free_start[s] = ($urandom % 100) < free_pct;
      env_free_cell[s*CELL_W+:CELL_W] = CELL_W'($urandom);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    track_cell = CELL_W'($urandom);
    env_pop = '0;
    env_free_start = '0;
    env_free_cell = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < cycles; t++) begin
      if (t % 2000 == 0) begin
        pop_pct  = 10 + $urandom % 90;
        free_pct = 10 + $urandom % 90;
      end
      @(negedge clk);
      drive();
      // a reset now and then, in the middle of traffic
      if ((t % 7919) == 7918) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display("pops %0d, frees %0d, tracked cell handed out %0d times", pops, frees, track_pops);
    if (pops > cycles / 10 && frees > cycles / 10 && track_pops > 0) begin
      $display("%0d passed, 0 failed", pops + frees);
    end else begin
      $error("too little traffic");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      pops <= pops + $countones(u_harness.free_bank_pop);
      frees <= frees + $countones(u_harness.src_take);
      track_pops <= track_pops + int'(u_harness.track_pop);
    end
  end

endmodule

bind htm_formal_flist htm_formal_flist_sva #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DESTS  (NUM_DESTS),
    .NUM_CELLS  (NUM_CELLS),
    .NUM_BANKS  (NUM_BANKS),
    .FLIGHT_W   (FLIGHT_W),
    .PUSH_BOUND (PUSH_BOUND),
    .AVAIL_BOUND(AVAIL_BOUND)
) u_formal_flist_sva (.*);
