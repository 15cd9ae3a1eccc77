// Random legal traffic through the walker progress formal harness, with its concurrent checker bound.
module tb_htm_formal_walk_progress;

  // Two ports leave the link arbiter with a single quad, which lint flags,
  // so the lint build is four ports and the tests also run two.
  parameter NUM_PORTS = 4;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 8;

  `include "htm_defs.vh"

  localparam int P = NUM_PORTS;
  localparam int O = NUM_OUTPUTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [O-1:0] env_disp;
  logic [O*DESC_W-1:0] env_disp_desc;
  logic [O-1:0] env_req_ready;
  int seed;
  int cycles = 30000;
  int requests = 0;
  int firsts = 0;

  always #1 clk = ~clk;

  htm_formal_walk_progress #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .env_disp     (env_disp),
      .env_disp_desc(env_disp_desc),
      .env_req_ready(env_req_ready)
  );

  // LINK RAM CONTENTS
  // The harness holds the link writes off, so the link banks get random
  // pointers, as the proof leaves them arbitrary.
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_fill
      initial begin
        for (int i = 0; i < BANK_DEPTH; i++) begin
          u_harness.u_walk.u_clink.g_bank[bank].u_ram.mem[i] = CELL_W'($urandom);
        end
      end
    end
  endgenerate

  // STIMULUS
  // Short frames most of the time, so that walkers go idle often.
  int disp_pct;

  function automatic logic [DESC_W-1:0] random_desc();
    logic [DESC_W-1:0] desc;
    desc = '0;
    desc[DESC_FIRST_LSB+:CELL_W] = CELL_W'($urandom);
    desc[DESC_SECOND_LSB+:CELL_W] = CELL_W'($urandom);
    desc[DESC_LEN_LSB+:LEN_W] = ($urandom % 8 == 0) ? LEN_W'(1 + $urandom % MAX_FRAME) :
        LEN_W'(1 + $urandom % 300);
    desc[DESC_PORT_LSB+:PORT_W] = PORT_W'($urandom);
    return desc;
  endfunction

  task automatic drive();
    for (int o = 0; o < O; o++) begin
      env_disp[o] = ($urandom % 100) < disp_pct;
      env_disp_desc[o*DESC_W+:DESC_W] = random_desc();
      env_req_ready[o] = ($urandom % 4) != 0;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    {env_disp, env_req_ready} = '0;
    env_disp_desc = '0;
    for (int t = 0; t < cycles; t++) begin
      // each stretch starts from reset, so that first-request checks are armed again
      if (t % 1500 == 0) begin
        rst_n = 1'b0;
        disp_pct = 1 + $urandom % 30;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("requests on output 0: %0d, first requests checked: %0d", requests, firsts);
    if (requests > cycles / 20 && firsts > 0) begin
      $display("%0d passed, 0 failed", requests);
    end else begin
      $error("too little traffic");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      requests <= requests + int'(u_harness.req_take[0]);
      firsts   <= firsts + int'(u_harness.first_armed_q && u_harness.req_take[0]);
    end
  end

endmodule

bind htm_formal_walk_progress htm_formal_walk_progress_sva #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DESTS  (NUM_DESTS),
    .NUM_CELLS  (NUM_CELLS),
    .NUM_BANKS  (NUM_BANKS),
    .FIRST_BOUND(FIRST_BOUND),
    .GAP_BOUND  (GAP_BOUND)
) u_formal_walk_progress_sva (.*);
