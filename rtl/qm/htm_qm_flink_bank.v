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
  localparam [WQ_CNT_W-1:0] WQ_STALL_POP = WQ_STALL_AT + 1'b1;  // the same level counted before a pop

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
  // Reads go ahead of queued writes, so the youngest queued write of the address wins. The
  // compare runs in the data cycle, off the arbitration path, on the queue as it stands then.
  // It still holds every write of the grant cycle in the same slot, because no write leaves in
  // a cycle with a read. The writes pushed in the grant cycle are to tails and restored frames,
  // whose link entries no fetch in flight reads.
  reg rd_valid_q;  // a read returns this cycle
  reg [INDEX_W-1:0] rd_index_q;
  reg fwd_hit;
  reg [DESC_W-1:0] fwd_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_any;
    end
  end

  always @(posedge clk) begin
    if (rd_any) begin
      rd_index_q <= rd_sel_index;
    end
  end

  always @* begin
    fwd_hit  = 1'b0;
    fwd_desc = {DESC_W{1'b0}};
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if ((i < wq_count_q) && (wq_index_q[i] == rd_index_q)) begin
        fwd_hit  = 1'b1;
        fwd_desc = wq_desc_q[i];
      end
    end
  end

  wire fwd_use = rd_valid_q && fwd_hit;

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

  assign rd_desc = fwd_use ? fwd_desc : ram_rdata;

  // WRITE QUEUE
  // Slot 0 is the oldest. Pushes of one cycle land in lane order behind the survivors. The pop
  // follows the read arbitration, so each lane's slot is counted without it and the pop only
  // picks between the two candidate slots at the end.
  reg [WQ_CNT_W-1:0] wq_pos[0:WR_LANES-1];  // slot of the lane if nothing pops
  reg [WQ_CNT_W-1:0] wq_count_push;  // count after the pushes, before the pop
  integer s;
  integer l;

  always @* begin
    wq_count_push = wq_count_q;
    for (l = 0; l < WR_LANES; l = l + 1) begin
      wq_pos[l]     = wq_count_push;
      wq_count_push = wq_count_push + {{(WQ_CNT_W - 1) {1'b0}}, push_valid[l]};
    end
  end

  wire [WQ_CNT_W-1:0] wq_count_d = wq_count_push - {{(WQ_CNT_W - 1) {1'b0}}, wq_pop};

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
        if (push_valid[l] && (wq_pop ? (wq_pos[l] == s[WQ_CNT_W-1:0] + 1'b1) :
                                       (wq_pos[l] == s[WQ_CNT_W-1:0]))) begin
          wq_index_q[s] <= push_index[l*INDEX_W+:INDEX_W];
          wq_desc_q[s]  <= push_desc[l*DESC_W+:DESC_W];
        end
      end
    end
  end

  assign bank_stall = wq_pop ? (wq_count_push > WQ_STALL_POP) : (wq_count_push > WQ_STALL_AT);

endmodule
