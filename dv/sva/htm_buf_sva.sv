// Bound checker of the cell buffer crossbars.
module htm_buf_sva (
    clk,
    rst_n,
    ing_buf_wr_valid,
    ing_buf_wr_cell,
    ing_buf_wr_data,
    rd_buf_rd_valid,
    rd_buf_rd_index,
    rd_buf_rd_out,
    rd_buf_rd_tag,
    buf_rd_ret_valid,
    buf_rd_ret_tag,
    buf_bank_we,
    buf_bank_en_s1,
    buf_bank_we_s1,
    buf_bank_addr_s1,
    buf_bank_wdata_s1
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam B = NUM_BANKS;

  input wire clk;
  input wire rst_n;
  input wire [P-1:0] ing_buf_wr_valid;
  input wire [P*CELL_W-1:0] ing_buf_wr_cell;
  input wire [P*CELL_DATA_W-1:0] ing_buf_wr_data;
  input wire [B-1:0] rd_buf_rd_valid;
  input wire [B*INDEX_W-1:0] rd_buf_rd_index;
  input wire [B*OUT_W-1:0] rd_buf_rd_out;
  input wire [B*ROB_W-1:0] rd_buf_rd_tag;
  input wire [O-1:0] buf_rd_ret_valid;
  input wire [O*ROB_W-1:0] buf_rd_ret_tag;
  input wire [B-1:0] buf_bank_we;
  input wire [B-1:0] buf_bank_en_s1;
  input wire [B-1:0] buf_bank_we_s1;
  input wire [B*INDEX_W-1:0] buf_bank_addr_s1;
  input wire [B*CELL_DATA_W-1:0] buf_bank_wdata_s1;

  // DECODES
  logic [B-1:0] sva_wr_mask;
  logic [B-1:0] sva_wr_twice;
  logic [NUM_PAIRS-1:0] sva_pair_mask;
  logic [NUM_PAIRS-1:0] sva_pair_twice;
  logic [B*INDEX_W-1:0] sva_wr_index;
  logic [B*CELL_DATA_W-1:0] sva_wr_data;
  logic [O-1:0] sva_lane_req;
  logic [O*ROB_W-1:0] sva_lane_tag;
  logic [O*B-1:0] sva_lane_hits;

  always_comb begin
    sva_wr_mask    = '0;
    sva_wr_twice   = '0;
    sva_pair_mask  = '0;
    sva_pair_twice = '0;
    sva_wr_index   = '0;
    sva_wr_data    = '0;
    for (int p = 0; p < P; p++) begin
      if (ing_buf_wr_valid[p]) begin
        automatic int bank = int'(ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]);
        if (sva_wr_mask[bank]) sva_wr_twice[bank] = 1'b1;
        if (sva_pair_mask[bank/2]) sva_pair_twice[bank/2] = 1'b1;
        sva_wr_mask[bank] = 1'b1;
        sva_pair_mask[bank/2] = 1'b1;
        sva_wr_index[bank*INDEX_W+:INDEX_W] = ing_buf_wr_cell[p*CELL_W+:INDEX_W];
        sva_wr_data[bank*CELL_DATA_W+:CELL_DATA_W] = ing_buf_wr_data[p*CELL_DATA_W+:CELL_DATA_W];
      end
    end
    sva_lane_req  = '0;
    sva_lane_tag  = '0;
    sva_lane_hits = '0;
    for (int b = 0; b < B; b++) begin
      for (int o = 0; o < O; o++) begin
        if (rd_buf_rd_valid[b] && rd_buf_rd_out[b*OUT_W+:OUT_W] == OUT_W'(o)) begin
          sva_lane_req[o] = 1'b1;
          sva_lane_tag[o*ROB_W+:ROB_W] = rd_buf_rd_tag[b*ROB_W+:ROB_W];
          sva_lane_hits[o*B+b] = 1'b1;
        end
      end
    end
  end

  // Writes of the last BUF_WR_LAT cycles, newest first.
  logic [B-1:0] sva_wr_mask_q[BUF_WR_LAT];
  logic [B*INDEX_W-1:0] sva_wr_index_q[BUF_WR_LAT];
  logic [B*CELL_DATA_W-1:0] sva_wr_data_q[BUF_WR_LAT];
  logic [BUF_WR_LAT:0] sva_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_filled <= '0;
      for (int k = 0; k < BUF_WR_LAT; k++) sva_wr_mask_q[k] <= '0;
    end else begin
      sva_filled <= {sva_filled[BUF_WR_LAT-1:0], 1'b1};
      sva_wr_mask_q[0] <= sva_wr_mask;
      for (int k = 1; k < BUF_WR_LAT; k++) sva_wr_mask_q[k] <= sva_wr_mask_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    sva_wr_index_q[0] <= sva_wr_index;
    sva_wr_data_q[0]  <= sva_wr_data;
    for (int k = 1; k < BUF_WR_LAT; k++) begin
      sva_wr_index_q[k] <= sva_wr_index_q[k-1];
      sva_wr_data_q[k]  <= sva_wr_data_q[k-1];
    end
  end

  // A read that reaches its bank before a write of the same cell returns the old word.
  logic [B-1:0] sva_read_stale;

  always_comb begin
    sva_read_stale = '0;
    for (int b = 0; b < B; b++) begin
      if (rd_buf_rd_valid[b]) begin
        if (sva_wr_mask[b] && sva_wr_index[b*INDEX_W+:INDEX_W] == rd_buf_rd_index[b*INDEX_W+:INDEX_W])
          sva_read_stale[b] = 1'b1;
        if (sva_wr_mask_q[0][b] &&
            sva_wr_index_q[0][b*INDEX_W+:INDEX_W] == rd_buf_rd_index[b*INDEX_W+:INDEX_W])
          sva_read_stale[b] = 1'b1;
      end
    end
  end

  // WRITES AND READS SHARE NO BANK
  a_one_writer_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_twice == '0);

  a_one_writer_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n) sva_pair_twice == '0);

  a_no_read_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_buf_rd_valid & sva_wr_mask_q[BUF_WR_LAT-2]) == '0);

  a_no_read_at_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_buf_rd_valid & buf_bank_we) == '0);

  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) sva_read_stale == '0);

  // BANK INPUT REGISTERS
  a_bank_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (buf_bank_we_s1 & ~buf_bank_en_s1) == '0);

  // Every write accepted at a port reaches its bank BUF_WR_LAT cycles later with its word.
  a_write_reaches_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_filled[BUF_WR_LAT-1] |-> buf_bank_we_s1 == sva_wr_mask_q[BUF_WR_LAT-1]);

  genvar gb;
  generate
    for (gb = 0; gb < B; gb++) begin : g_bank
      a_write_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_filled[BUF_WR_LAT-1] && buf_bank_we_s1[gb] |->
          buf_bank_addr_s1[gb*INDEX_W+:INDEX_W] == sva_wr_index_q[BUF_WR_LAT-1][gb*INDEX_W+:INDEX_W] &&
          buf_bank_wdata_s1[gb*CELL_DATA_W+:CELL_DATA_W] ==
          sva_wr_data_q[BUF_WR_LAT-1][gb*CELL_DATA_W+:CELL_DATA_W]);
    end
  endgenerate

  // READ LANES
  genvar go;
  generate
    for (go = 0; go < O; go++) begin : g_lane
      a_one_read_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sva_lane_hits[go*B+:B]));

      a_return_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_lane_req[go] |-> ##BUF_RD_LAT buf_rd_ret_valid[go]);

      a_return_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_lane_req[go] |-> ##BUF_RD_LAT
          (buf_rd_ret_tag[go*ROB_W+:ROB_W] == $past(
          sva_lane_tag[go*ROB_W+:ROB_W], BUF_RD_LAT
      )));

      a_no_stray_return :
      assert property (@(posedge clk) disable iff (!rst_n) buf_rd_ret_valid[go] |-> $past(
          sva_lane_req[go], BUF_RD_LAT
      ));
    end
  endgenerate

endmodule

bind htm_buf htm_buf_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_buf_sva (.*);
