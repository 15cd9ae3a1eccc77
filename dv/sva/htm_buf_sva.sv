// Bound checker of the cell buffer crossbars.
module htm_buf_sva (
    clk,
    rst_n,
    ing_buf_wr_valid,
    ing_buf_wr_cell,
    rd_buf_rd_valid,
    rd_buf_rd_out,
    rd_buf_rd_tag,
    buf_rd_ret_valid,
    buf_rd_ret_tag,
    buf_bank_we,
    buf_bank_en_s1,
    buf_bank_we_s1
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
  input wire [B-1:0] rd_buf_rd_valid;
  input wire [B*OUT_W-1:0] rd_buf_rd_out;
  input wire [B*ROB_W-1:0] rd_buf_rd_tag;
  input wire [O-1:0] buf_rd_ret_valid;
  input wire [O*ROB_W-1:0] buf_rd_ret_tag;
  input wire [B-1:0] buf_bank_we;
  input wire [B-1:0] buf_bank_en_s1;
  input wire [B-1:0] buf_bank_we_s1;

  // DECODES
  logic [B-1:0] sva_wr_mask;
  logic [B-1:0] sva_wr_twice;
  logic [O-1:0] sva_lane_req;
  logic [O*ROB_W-1:0] sva_lane_tag;
  logic [O*B-1:0] sva_lane_hits;

  always_comb begin
    sva_wr_mask  = '0;
    sva_wr_twice = '0;
    for (int p = 0; p < P; p++) begin
      if (ing_buf_wr_valid[p]) begin
        if (sva_wr_mask[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]]) begin
          sva_wr_twice[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]] = 1'b1;
        end
        sva_wr_mask[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]] = 1'b1;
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

  // WRITES AND READS SHARE NO BANK
  a_one_writer_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_twice == '0);

  a_no_read_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_buf_rd_valid & sva_wr_mask) == '0);

  a_no_read_at_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_buf_rd_valid & buf_bank_we) == '0);

  // BANK INPUT REGISTERS
  a_bank_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (buf_bank_we_s1 & ~buf_bank_en_s1) == '0);

  a_bank_write_delay :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 buf_bank_we_s1 == $past(sva_wr_mask));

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
