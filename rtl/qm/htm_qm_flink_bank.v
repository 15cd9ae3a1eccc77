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
  // Ready is a flop, so two cycles of writes may still arrive after a stall decision.
  localparam WQ_STALL_AT = WQ_DEPTH - 2 * WR_LANES;  // stall with more writes queued than this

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

  reg [INDEX_W-1:0] wq_index_q[0:WQ_DEPTH-1];
  reg [DESC_W-1:0] wq_desc_q[0:WQ_DEPTH-1];
  reg [WQ_DEPTH-1:0] wq_fill_q;  // slot s holds a write, filled from slot 0
  wire [DESC_W-1:0] ram_rdata;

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
      if (wq_fill_q[i] && (wq_index_q[i] == rd_index_q)) begin
        fwd_hit  = 1'b1;
        fwd_desc = wq_desc_q[i];
      end
    end
  end

  wire fwd_use = rd_valid_q && fwd_hit;

  // RAM PORT
  wire wq_pop = !rd_any && wq_fill_q[0];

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
  // Slot 0 is the oldest. Pushes of one cycle land in lane order behind the survivors. The fill
  // is a thermometer, so the first free slot is one-hot, and each lane's rank among the pushes
  // is one-hot too. A slot then finds its lane from two-input terms instead of adding and
  // comparing counts. The pop follows the read arbitration, so both the slot without a pop and
  // the one below it are worked out, and the pop only picks between them at the end.
  wire [WQ_DEPTH:0] wq_free_at = {wq_fill_q, 1'b1} & ~{1'b0, wq_fill_q};  // one-hot fill count
  reg [WR_LANES-1:0] push_rank[0:WR_LANES-1];  // bit r: r pushes in the lanes before
  reg [WR_LANES-1:0] take_stay[0:WQ_DEPTH-1];  // lanes that land in slot s without a pop
  reg [WR_LANES-1:0] take_pop[0:WQ_DEPTH-1];  // the same with a pop
  reg [WR_LANES-1:0] take[0:WQ_DEPTH-1];
  reg [INDEX_W-1:0] take_index[0:WQ_DEPTH-1];
  reg [DESC_W-1:0] take_desc[0:WQ_DEPTH-1];
  reg [WQ_DEPTH-1:0] wq_fill_push;  // fill after the pushes, before the pop
  reg [WQ_DEPTH-1:0] wq_fill_d;
  integer s;
  integer l;
  integer r;

  always @* begin
    push_rank[0] = {{(WR_LANES - 1) {1'b0}}, 1'b1};
    for (l = 1; l < WR_LANES; l = l + 1) begin
      push_rank[l] = push_valid[l-1] ? (push_rank[l-1] << 1) : push_rank[l-1];
    end

    for (s = 0; s < WQ_DEPTH; s = s + 1) begin
      for (l = 0; l < WR_LANES; l = l + 1) begin
        take_stay[s][l] = 1'b0;
        take_pop[s][l]  = 1'b0;
        for (r = 0; r < WR_LANES; r = r + 1) begin
          if (s >= r) begin
            take_stay[s][l] = take_stay[s][l] || (push_rank[l][r] && wq_free_at[s-r]);
          end
          if (s + 1 >= r) begin
            take_pop[s][l] = take_pop[s][l] || (push_rank[l][r] && wq_free_at[s+1-r]);
          end
        end
        take_stay[s][l] = take_stay[s][l] && push_valid[l];
        take_pop[s][l]  = take_pop[s][l] && push_valid[l];
      end
      take[s] = wq_pop ? take_pop[s] : take_stay[s];
      wq_fill_push[s] = wq_fill_q[s] || (|take_stay[s]);
    end

    // one lane at most takes a slot, so an AND-OR picks its data
    for (s = 0; s < WQ_DEPTH; s = s + 1) begin
      take_index[s] = {INDEX_W{1'b0}};
      take_desc[s]  = {DESC_W{1'b0}};
      for (l = 0; l < WR_LANES; l = l + 1) begin
        take_index[s] = take_index[s] | ({INDEX_W{take[s][l]}} & push_index[l*INDEX_W+:INDEX_W]);
        take_desc[s]  = take_desc[s] | ({DESC_W{take[s][l]}} & push_desc[l*DESC_W+:DESC_W]);
      end
    end

    wq_fill_d = wq_pop ? (wq_fill_push >> 1) : wq_fill_push;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_fill_q <= {WQ_DEPTH{1'b0}};
    end else begin
      wq_fill_q <= wq_fill_d;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < WQ_DEPTH; s = s + 1) begin
      if (|take[s]) begin
        wq_index_q[s] <= take_index[s];
        wq_desc_q[s]  <= take_desc[s];
      end else if (wq_pop && (s < WQ_DEPTH - 1)) begin
        wq_index_q[s] <= wq_index_q[s+1];
        wq_desc_q[s]  <= wq_desc_q[s+1];
      end
    end
  end

  // The stall counts the writes before a pop of the same cycle, because the pop waits for the
  // read arbitration and drives every slot. Ready may then stay low one cycle longer than needed.
  assign bank_stall = wq_fill_push[WQ_STALL_AT];

endmodule
