// Random legal traffic through the drain progress formal harness, with its concurrent checker bound.
module tb_htm_formal_drain_progress;

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam int RunCycles = 1500;  // cycles between resets, one slot each

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [33:0] env_deadline;
  logic [ROW_W-1:0] env_row;
  logic [2:0] env_tb_step;
  logic env_ready;
  logic env_down;
  logic [1:0] env_enq;
  logic [1:0] env_fetch;
  logic [LEN_W-1:0] env_len;
  logic env_disp_ready;
  logic env_rst_ready;
  logic env_first_ready;
  logic [4:0] env_beats;
  logic env_tready;
  logic env_ack_ready;
  int seed;
  int runs = 40;
  int dispatches = 0;
  int starts = 0;
  int truncations = 0;
  int restores = 0;
  int progress_checks = 0;
  int shut_busy = 0;

  always #1 clk = ~clk;

  htm_formal_drain_progress #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_harness (
      .clk            (clk),
      .rst_n          (rst_n),
      .env_deadline   (env_deadline),
      .env_row        (env_row),
      .env_tb_step    (env_tb_step),
      .env_ready      (env_ready),
      .env_down       (env_down),
      .env_enq        (env_enq),
      .env_fetch      (env_fetch),
      .env_len        (env_len),
      .env_disp_ready (env_disp_ready),
      .env_rst_ready  (env_rst_ready),
      .env_first_ready(env_first_ready),
      .env_beats      (env_beats),
      .env_tready     (env_tready),
      .env_ack_ready  (env_ack_ready)
  );

  // STIMULUS
  // Each run is one slot with its own deadline, ready delay, down, traffic and sink.
  int ready_at;
  int down_at;
  int enq_pct;
  int stall_pct;
  int short_pct;

  task automatic drive(input int t);
    // the testbench timebase steps 2 or 3 ns, with other legal steps now and then
    env_tb_step = ($urandom % 20 == 0) ? 3'($urandom % 5) : (($urandom % 12 == 0) ? 3'd3 : 3'd2);
    env_ready = (t == ready_at) || ($urandom % 500 == 0);
    env_down = (t == down_at) || ($urandom % 2000 == 0);
    for (int c = 0; c < 2; c++) begin
      env_enq[c]   = ($urandom % 100) < enq_pct;
      env_fetch[c] = ($urandom % 3) == 0;
    end
    env_len = ($urandom % 100 < short_pct) ? LEN_W'(64 + $urandom % 200) : LEN_W'($urandom % (MAX_FRAME + 200));
    env_disp_ready = ($urandom % 3) == 0;
    env_rst_ready = ($urandom % 2) == 0;
    env_first_ready = ($urandom % 3) != 0;
    env_beats = 5'($urandom);
    env_tready = ($urandom % 100) >= stall_pct;
    env_ack_ready = ($urandom % 2) == 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("runs=%d", runs));
    {env_ready, env_down, env_enq, env_fetch, env_disp_ready, env_rst_ready} = '0;
    {env_first_ready, env_tready, env_ack_ready} = '0;
    env_tb_step = 3'd2;
    env_len = '0;
    env_beats = '0;
    for (int r = 0; r < runs; r++) begin
      rst_n = 1'b0;
      env_deadline = 34'(($urandom % 4 == 0) ? 60 + $urandom % 200 : 300 + $urandom % 2000);
      env_row = ROW_W'($urandom);
      ready_at = $urandom % 60;
      down_at = ($urandom % 3 == 0) ? int'($urandom % 900) : -1;
      enq_pct = 5 + $urandom % 60;
      stall_pct = $urandom % 40;
      short_pct = $urandom % 100;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int t = 0; t < RunCycles; t++) begin
        @(negedge clk);
        drive(t);
      end
    end
    @(negedge clk);
    $display(
        "dispatches %0d, starts %0d, truncations %0d, restores %0d, progress checks %0d, closes with frames %0d",
        dispatches, starts, truncations, restores, progress_checks, shut_busy);
    if (dispatches > runs * 10 && truncations > runs / 8 && restores > 0 && progress_checks > runs / 2 &&
        shut_busy > runs / 4) begin
      $display("%0d passed, 0 failed", dispatches);
    end else begin
      $error("too little traffic");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      dispatches <= dispatches + int'(u_harness.disp_xfer);
      starts <= starts + int'(u_harness.rd_first_take);
      truncations <= truncations + int'(u_harness.rd_end && u_harness.rd_busy_q && u_harness.rd_trunc_q);
      restores <= restores + int'(u_harness.rew_pop);
      progress_checks <= progress_checks + $countones(
          u_harness.progress_wait
      ) - int'(u_harness.progress_wait[0] && u_harness.progress_wait_q[0] != '0) -
          int'(u_harness.progress_wait[1] && u_harness.progress_wait_q[1] != '0);
      shut_busy <= shut_busy + int'(u_harness.shut_start && u_harness.held_q != '0);
    end
  end

endmodule

bind htm_formal_drain_progress htm_formal_drain_progress_sva #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_DESTS     (NUM_DESTS),
    .NUM_CELLS     (NUM_CELLS),
    .NUM_BANKS     (NUM_BANKS),
    .PROGRESS_BOUND(PROGRESS_BOUND),
    .IDLE_BOUND    (IDLE_BOUND)
) u_formal_drain_progress_sva (.*);
