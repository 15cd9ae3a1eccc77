// Random legal traffic through the free-list formal harness, with its concurrent checker bound.
module tb_htm_formal_flist;

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam int O = NUM_OUTPUTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_PORTS-1:0] env_store;
  logic [NUM_PORTS-1:0] env_own;
  logic [NUM_PORTS-1:0] env_hi;
  logic [NUM_PORTS-1:0] env_end;
  logic [NUM_PORTS-1:0] env_good;
  logic [NUM_PORTS*CLASS_W-1:0] env_class;
  logic [NUM_PORTS-1:0] env_busy;
  logic [NUM_PORTS-1:0] env_idle;
  logic [NUM_PORTS-1:0] env_lossy;
  logic [NUM_PORTS-1:0] env_shallow;
  logic [NUM_BANKS/2-1:0] env_low;
  logic [NUM_BANKS-1:0] env_hold;
  logic [NUM_BANKS-1:0] env_above;
  logic [O-1:0] env_free_start;
  logic [O*CELL_W-1:0] env_free_cell;
  int seed;
  int cycles = 20000;
  int stores = 0;
  int log_returns = 0;
  int out_frees = 0;

  always #1 clk = ~clk;

  htm_formal_flist #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_store     (env_store),
      .env_own       (env_own),
      .env_hi        (env_hi),
      .env_end       (env_end),
      .env_good      (env_good),
      .env_class     (env_class),
      .env_busy      (env_busy),
      .env_idle      (env_idle),
      .env_lossy     (env_lossy),
      .env_shallow   (env_shallow),
      .env_low       (env_low),
      .env_hold      (env_hold),
      .env_above     (env_above),
      .env_free_start(env_free_start),
      .env_free_cell (env_free_cell)
  );

  // STIMULUS
  // Phases change the store, end, discard and free rates so that full and empty lists,
  // full logs and long discard backlogs all occur. Frees name random cells, and the
  // harness starts only those of enqueued frames.
  int store_pct;
  int end_pct;
  int good_pct;
  int free_pct;

  int contend;
  int now;
  int met_outputs = 0;

  // Bank of the write of port 0 that leaves its log 2 cycles from now.
  localparam int LineDepth = 4;
  int wr0_bank[LineDepth];
  int log0_bank_ahead;

  always @(posedge clk) begin
    for (int d = LineDepth - 1; d > 0; d--) wr0_bank[d] <= wr0_bank[d-1];
    wr0_bank[0] <= u_harness.wr_valid_q[0] ? int'(u_harness.wr_cell_q[INDEX_W+:BANK_W]) : 0;
  end

  assign log0_bank_ahead = wr0_bank[LineDepth-3];

  task automatic drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env_store[p] = ($urandom % 100) < store_pct;
      env_own[p] = ($urandom % 4) != 0;
      env_hi[p] = $urandom;
      env_end[p] = ($urandom % 100) < end_pct;
      env_good[p] = ($urandom % 100) < good_pct;
      env_class[p*CLASS_W+:CLASS_W] = CLASS_W'($urandom);
      env_busy[p] = $urandom;
      env_idle[p] = ($urandom % 3) == 0;
      env_lossy[p] = $urandom;
      env_shallow[p] = $urandom;
      // port 0 discards every frame and stores in the low bank of a pair, the others store
      // good frames
      if (contend != 0) begin
        env_store[p] = 1'b1;
        env_good[p]  = (p != 0);
        env_hi[p]    = 1'b0;
      end
    end
    for (int q = 0; q < NUM_BANKS / 2; q++) env_low[q] = ($urandom % 4) == 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      env_hold[b]  = ($urandom % 8) == 0;
      env_above[b] = ($urandom % 4) != 0;
    end
    for (int o = 0; o < O; o++) begin
      env_free_start[o] = ($urandom % 100) < free_pct;
      env_free_cell[o*CELL_W+:CELL_W] = CELL_W'($urandom);
      // Frees are held for 200 cycles and then let go for 200. In that time each names an
      // enqueued cell of the bank that log 0 returns to a few cycles later, so that the
      // outputs meet the log there, or another enqueued cell when that bank has none.
      if (contend != 0) begin
        int start;
        int target;
        bit found;
        env_free_start[o] = (now / 200) % 2 == 1;
        target = log0_bank_ahead;
        start = $urandom % BANK_DEPTH;
        found = 0;
        for (int k = 0; k < BANK_DEPTH && env_free_start[o] && !found; k++) begin
          env_free_cell[o*CELL_W+:CELL_W] = CELL_W'(target * BANK_DEPTH + (start + k) % BANK_DEPTH);
          found = (u_harness.state_q[target*BANK_DEPTH+(start+k)%BANK_DEPTH] == 3'd3);
        end
        start = $urandom % NUM_CELLS;
        for (int k = 0; k < NUM_CELLS && env_free_start[o] && !found; k++) begin
          env_free_cell[o*CELL_W+:CELL_W] = CELL_W'((start + k) % NUM_CELLS);
          found = (u_harness.state_q[(start+k)%NUM_CELLS] == 3'd3);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    if (!$value$plusargs("contend=%d", contend)) contend = 0;
    env_store = '0;
    env_own = '0;
    env_hi = '0;
    env_busy = '0;
    env_idle = '0;
    env_lossy = '0;
    env_shallow = '0;
    env_low = '0;
    env_hold = '0;
    env_above = '0;
    env_end = '0;
    env_good = '0;
    env_class = '0;
    env_free_start = '0;
    env_free_cell = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < cycles; t++) begin
      if (t % 2000 == 0) begin
        store_pct = 10 + $urandom % 90;
        end_pct   = 5 + $urandom % 60;
        good_pct  = $urandom % 101;
        free_pct  = 10 + $urandom % 90;
      end
      @(negedge clk);
      now = t;
      drive();
      // a reset now and then, in the middle of traffic
      if ((t % 7919) == 7918) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display("stores %0d, log returns %0d, output frees %0d", stores, log_returns, out_frees);
    if (contend != 0) begin
      $display("log 0 met two or more outputs at its bank in %0d cycles", met_outputs);
      if (met_outputs < cycles / 100) begin
        $error("too little contention at the bank of log 0");
        $display("0 passed, 1 failed");
        $finish;
      end
    end
    if (stores > cycles / 10 && log_returns > cycles / 20 && out_frees > cycles / 20) begin
      $display("%0d passed, 0 failed", stores + log_returns + out_frees);
    end else begin
      $error("too little traffic");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  // CONTENTION AT THE BANK OF LOG 0
  // Cycles where log 0 returns a cell to a bank at which two or more output frees wait. The
  // bound checker requires every return exactly LINE_DEPTH cycles after its write there too.
  logic [BANK_W-1:0] log0_bank;
  int outputs_at_bank;

  always_comb begin
    log0_bank = u_harness.log_ret_cell[INDEX_W+:BANK_W];
    outputs_at_bank = 0;
    for (int o = 0; o < O; o++)
    if (u_harness.u_free.rd_valid[o] && u_harness.u_free.rd_head_bank[o*NUM_BANKS+log0_bank])
      outputs_at_bank++;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.log_ret_valid[0] && outputs_at_bank >= 2) met_outputs <= met_outputs + 1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      stores <= stores + $countones(u_harness.store);
      log_returns <= log_returns + $countones(u_harness.log_ret_valid);
      out_frees <= out_frees + $countones(u_harness.src_take);
    end
  end

endmodule

bind htm_formal_flist htm_formal_flist_sva #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DESTS  (NUM_DESTS),
    .NUM_CELLS  (NUM_CELLS),
    .NUM_BANKS  (NUM_BANKS),
    .LINE_DEPTH (LINE_DEPTH),
    .PUSH_BOUND (PUSH_BOUND),
    .AVAIL_BOUND(AVAIL_BOUND)
) u_formal_flist_sva (.*);
