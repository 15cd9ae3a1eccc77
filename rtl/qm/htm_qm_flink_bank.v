// One frame-link bank with its ordered write queue, read arbiter and forwarding.
module htm_qm_flink_bank (
    clk,
    rst_n,
    push_valid,
    push_index,
    push_desc,
    rd_req,
    rd_index,
    rd_grant,
    rd_desc,
    bank_stall
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam ENQ_LANES = (NUM_PORTS + 1) / 2;
  localparam WR_LANES = ENQ_LANES + 1;  // enqueue lanes and the restore
  localparam WQ_DEPTH = 2 * WR_LANES + 4;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  // Ready is a flop, so two cycles of writes may still arrive after a stall decision.
  localparam STALL_LEVEL = WQ_DEPTH - 2 * WR_LANES;
  localparam [WQ_CNT_W-1:0] WQ_STALL_AT = STALL_LEVEL[WQ_CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // WRITES FOR THIS BANK
  input wire [WR_LANES-1:0] push_valid;
  input wire [WR_LANES*INDEX_W-1:0] push_index;
  input wire [WR_LANES*DESC_W-1:0] push_desc;

  // READS FROM THE FETCH LANES
  input wire [NUM_OUTPUTS-1:0] rd_req;
  input wire [NUM_OUTPUTS*INDEX_W-1:0] rd_index;
  output wire [NUM_OUTPUTS-1:0] rd_grant;
  output wire [DESC_W-1:0] rd_desc;  // the cycle after the grant

  output wire bank_stall;

  reg  [ INDEX_W-1:0] wq_index_q [0:WQ_DEPTH-1];
  reg  [  DESC_W-1:0] wq_desc_q  [0:WQ_DEPTH-1];
  reg  [WQ_CNT_W-1:0] wq_count_q;
  reg                 fwd_hit_q;
  reg  [  DESC_W-1:0] fwd_desc_q;
  wire [  DESC_W-1:0] ram_rdata;

  // READ ARBITER
  htm_rr_arb #(
      .N(NUM_OUTPUTS)
  ) u_rd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rd_req),
      .accept(1'b1),
      .grant (rd_grant)
  );

  wire rd_any = |rd_req;
  reg [INDEX_W-1:0] rd_sel_index;
  integer i;

  always @* begin
    rd_sel_index = {INDEX_W{1'b0}};
    for (i = 0; i < NUM_OUTPUTS; i = i + 1) begin
      if (rd_grant[i]) begin
        rd_sel_index = rd_sel_index | rd_index[i*INDEX_W+:INDEX_W];
      end
    end
  end

  // FORWARDING
  // Reads go ahead of queued writes, so the youngest queued write of the address wins.
  reg fwd_hit;
  reg [DESC_W-1:0] fwd_desc;

  always @* begin
    fwd_hit  = 1'b0;
    fwd_desc = {DESC_W{1'b0}};
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if ((i < wq_count_q) && (wq_index_q[i] == rd_sel_index)) begin
        fwd_hit  = 1'b1;
        fwd_desc = wq_desc_q[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit_q <= 1'b0;
    end else begin
      fwd_hit_q <= rd_any && fwd_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_any) begin
      fwd_desc_q <= fwd_desc;
    end
  end

  // RAM PORT
  wire wq_pop = !rd_any && (wq_count_q != {WQ_CNT_W{1'b0}});

  htm_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(DESC_W)
  ) u_ram (
      .clk  (clk),
      .en   (rd_any || wq_pop),
      .we   (!rd_any),
      .addr (rd_any ? rd_sel_index : wq_index_q[0]),
      .wdata(wq_desc_q[0]),
      .rdata(ram_rdata)
  );

  assign rd_desc = fwd_hit_q ? fwd_desc_q : ram_rdata;

  // WRITE QUEUE
  // Slot 0 is the oldest. Pushes of one cycle land in lane order behind the survivors.
  reg     [WQ_CNT_W-1:0] wq_base;
  reg     [WQ_CNT_W-1:0] wq_pos     [0:WR_LANES-1];
  reg     [WQ_CNT_W-1:0] wq_count_d;
  integer                s;
  integer                l;

  always @* begin
    wq_base    = wq_count_q - {{(WQ_CNT_W - 1) {1'b0}}, wq_pop};
    wq_count_d = wq_base;
    for (l = 0; l < WR_LANES; l = l + 1) begin
      wq_pos[l]  = wq_count_d;
      wq_count_d = wq_count_d + {{(WQ_CNT_W - 1) {1'b0}}, push_valid[l]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_count_q <= {WQ_CNT_W{1'b0}};
    end else begin
      wq_count_q <= wq_count_d;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < WQ_DEPTH; s = s + 1) begin
      if (wq_pop && (s < WQ_DEPTH - 1)) begin
        wq_index_q[s] <= wq_index_q[s+1];
        wq_desc_q[s]  <= wq_desc_q[s+1];
      end
      for (l = 0; l < WR_LANES; l = l + 1) begin
        if (push_valid[l] && (wq_pos[l] == s[WQ_CNT_W-1:0])) begin
          wq_index_q[s] <= push_index[l*INDEX_W+:INDEX_W];
          wq_desc_q[s]  <= push_desc[l*DESC_W+:DESC_W];
        end
      end
    end
  end

  assign bank_stall = (wq_count_d > WQ_STALL_AT);

endmodule
