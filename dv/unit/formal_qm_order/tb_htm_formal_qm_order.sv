// Random legal traffic through the queue-table formal harness, with its concurrent checker bound.
module tb_htm_formal_qm_order;

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam int P = NUM_PORTS;
  localparam int O = NUM_OUTPUTS;
  localparam int UsedW = 1;
  localparam int NumUsed = 2;
  localparam int RunCycles = 400;  // cycles between resets, each run tracks a new pair

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [P-1:0] env_enq_start;
  logic [P*UsedW-1:0] env_enq_pick;
  logic [P*CELL_W-1:0] env_enq_cell;
  logic [O-1:0] env_disp_start;
  logic [O*UsedW-1:0] env_disp_pick;
  logic env_rst_start;
  logic [UsedW-1:0] env_rst_pick;
  logic env_retire;
  logic [UsedW-1:0] env_retire_pick;
  logic [NumUsed*OUT_W-1:0] owner_map;
  logic [UsedW-1:0] track_pick;
  logic [CELL_W-1:0] track_a_cell;
  logic [CELL_W-1:0] track_b_cell;
  int seed;
  int runs = 60;
  int dispatches = 0;
  int restores = 0;
  int a_head_checks = 0;
  int b_head_checks = 0;
  int next_view_checks = 0;
  logic a_second_q = 1'b0;

  always #1 clk = ~clk;

  htm_formal_qm_order #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_harness (
      .clk            (clk),
      .rst_n          (rst_n),
      .env_enq_start  (env_enq_start),
      .env_enq_pick   (env_enq_pick),
      .env_enq_cell   (env_enq_cell),
      .env_disp_start (env_disp_start),
      .env_disp_pick  (env_disp_pick),
      .env_rst_start  (env_rst_start),
      .env_rst_pick   (env_rst_pick),
      .env_retire     (env_retire),
      .env_retire_pick(env_retire_pick),
      .owner_map      (owner_map),
      .track_pick     (track_pick),
      .track_a_cell   (track_a_cell),
      .track_b_cell   (track_b_cell)
  );

  // STIMULUS
  int enq_pct;
  int disp_pct;
  int rst_pct;

  task automatic drive();
    for (int i = 0; i < P; i++) begin
      env_enq_start[i] = ($urandom % 100) < enq_pct;
      // the tracked VOQ gets most of the traffic
      env_enq_pick[i*UsedW+:UsedW] = ($urandom % 4 != 0) ? track_pick : UsedW'($urandom);
      env_enq_cell[i*CELL_W+:CELL_W] = CELL_W'($urandom);
      if ($urandom % 4 == 0)
        env_enq_cell[i*CELL_W+:CELL_W] = ($urandom % 2) ? track_a_cell : track_b_cell;
    end
    for (int o = 0; o < O; o++) begin
      env_disp_start[o] = ($urandom % 100) < disp_pct;
      env_disp_pick[o*UsedW+:UsedW] = UsedW'($urandom);
    end
    env_rst_start = ($urandom % 100) < rst_pct;
    env_rst_pick = UsedW'($urandom);
    env_retire = ($urandom % 100) < 30;
    env_retire_pick = UsedW'($urandom);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("runs=%d", runs));
    {env_enq_start, env_disp_start, env_rst_start, env_retire} = '0;
    for (int r = 0; r < runs; r++) begin
      rst_n = 1'b0;
      for (int k = 0; k < NumUsed; k++) owner_map[k*OUT_W+:OUT_W] = OUT_W'($urandom % O);
      track_pick = UsedW'($urandom);
      track_a_cell = CELL_W'($urandom);
      track_b_cell = CELL_W'($urandom);
      enq_pct = 20 + $urandom % 80;
      disp_pct = 20 + $urandom % 80;
      rst_pct = $urandom % 40;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (RunCycles) begin
        @(negedge clk);
        drive();
      end
    end
    @(negedge clk);
    $display("dispatches %0d, restores %0d, head checks A %0d B %0d, next-slot view checks %0d",
             dispatches, restores, a_head_checks, b_head_checks, next_view_checks);
    if (dispatches > runs * 20 && restores > 0 && a_head_checks > 0 && b_head_checks > 0 &&
        next_view_checks > 0) begin
      $display("%0d passed, 0 failed", dispatches);
    end else begin
      $error("too little traffic");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    a_second_q <= u_harness.a_state_q == 2'd1 && u_harness.a_pos_q == 1;
    if (rst_n) begin
      dispatches <= dispatches + $countones(u_harness.disp_fire);
      restores   <= restores + int'(u_harness.rst_fire);
      if (u_harness.v_disp && u_harness.a_state_q == 2'd1 && u_harness.a_pos_q == '0) begin
        a_head_checks <= a_head_checks + 1;
      end
      if (u_harness.v_disp && u_harness.b_state_q == 2'd1 && u_harness.b_pos_q == '0) begin
        b_head_checks <= b_head_checks + 1;
      end
      if (a_second_q && u_harness.view_next_valid) begin
        next_view_checks <= next_view_checks + 1;
      end
    end
  end

endmodule

bind htm_formal_qm_order htm_formal_qm_order_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_formal_qm_order_sva (.*);
