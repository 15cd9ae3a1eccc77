// Shared cell buffer banks with the write and read crossbars.
module htm_buf (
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
    buf_rd_ret_data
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

  // WRITES FROM INGRESS
  input wire [P-1:0] ing_buf_wr_valid;
  input wire [P*CELL_W-1:0] ing_buf_wr_cell;
  input wire [P*CELL_DATA_W-1:0] ing_buf_wr_data;

  // READS FROM THE READ PATH
  input wire [B-1:0] rd_buf_rd_valid;
  input wire [B*INDEX_W-1:0] rd_buf_rd_index;
  input wire [B*OUT_W-1:0] rd_buf_rd_out;
  input wire [B*ROB_W-1:0] rd_buf_rd_tag;

  // READ RETURN PER OUTPUT LANE
  output reg [O-1:0] buf_rd_ret_valid;
  output reg [O*ROB_W-1:0] buf_rd_ret_tag;
  output reg [O*CELL_DATA_W-1:0] buf_rd_ret_data;

  integer p;
  integer b;
  integer o;
  genvar gb;

  // WRITE CROSSBAR
  // Ports are steered into the banks in the cycle they appear, so the bank inputs come from flops.
  reg [B-1:0] buf_bank_we;
  reg [B*INDEX_W-1:0] buf_bank_wr_index;
  reg [B*CELL_DATA_W-1:0] buf_bank_wr_data;
  reg buf_wr_hit;

  always @(*) begin
    buf_bank_we       = {B{1'b0}};
    buf_bank_wr_index = {(B * INDEX_W) {1'b0}};
    for (b = 0; b < B; b = b + 1) begin
      buf_bank_wr_data[b*CELL_DATA_W+:CELL_DATA_W] = {CELL_DATA_W{1'b0}};
      for (p = 0; p < P; p = p + 1) begin
        buf_wr_hit = ing_buf_wr_valid[p] &&
            (ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W] == b[BANK_W-1:0]);
        if (buf_wr_hit) begin
          buf_bank_we[b] = 1'b1;
        end
        buf_bank_wr_index[b*INDEX_W+:INDEX_W] = buf_bank_wr_index[b*INDEX_W+:INDEX_W] |
            ({INDEX_W{buf_wr_hit}} & ing_buf_wr_cell[p*CELL_W+:INDEX_W]);
        buf_bank_wr_data[b*CELL_DATA_W+:CELL_DATA_W] =
            buf_bank_wr_data[b*CELL_DATA_W+:CELL_DATA_W] |
            ({CELL_DATA_W{buf_wr_hit}} & ing_buf_wr_data[p*CELL_DATA_W+:CELL_DATA_W]);
      end
    end
  end

  // BANK INPUT REGISTERS
  reg [B-1:0] buf_bank_en_s1;
  reg [B-1:0] buf_bank_we_s1;
  reg [B*INDEX_W-1:0] buf_bank_addr_s1;
  reg [B*CELL_DATA_W-1:0] buf_bank_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_bank_en_s1 <= {B{1'b0}};
      buf_bank_we_s1 <= {B{1'b0}};
    end else begin
      buf_bank_en_s1 <= buf_bank_we | rd_buf_rd_valid;
      buf_bank_we_s1 <= buf_bank_we;
    end
  end

  // A bank with a write takes the write address.
  always @(posedge clk) begin
    for (b = 0; b < B; b = b + 1) begin
      buf_bank_addr_s1[b*INDEX_W+:INDEX_W] <= buf_bank_we[b] ?
          buf_bank_wr_index[b*INDEX_W+:INDEX_W] : rd_buf_rd_index[b*INDEX_W+:INDEX_W];
      if (buf_bank_we[b]) begin
        buf_bank_wdata_s1[b*CELL_DATA_W+:CELL_DATA_W] <=
            buf_bank_wr_data[b*CELL_DATA_W+:CELL_DATA_W];
      end
    end
  end

  // READ STAGE 1
  reg [B*O-1:0] buf_rd_lane_s1;
  reg [B*ROB_W-1:0] buf_rd_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_lane_s1 <= {(B * O) {1'b0}};
    end else begin
      for (b = 0; b < B; b = b + 1) begin
        for (o = 0; o < O; o = o + 1) begin
          buf_rd_lane_s1[b*O+o] <= rd_buf_rd_valid[b] &&
              (rd_buf_rd_out[b*OUT_W+:OUT_W] == o[OUT_W-1:0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    buf_rd_tag_s1 <= rd_buf_rd_tag;
  end

  // BANKS
  wire [B*CELL_DATA_W-1:0] buf_bank_rdata;

  generate
    for (gb = 0; gb < B; gb = gb + 1) begin : g_bank
      htm_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CELL_DATA_W)
      ) u_bank_ram (
          .clk  (clk),
          .en   (buf_bank_en_s1[gb]),
          .we   (buf_bank_we_s1[gb]),
          .addr (buf_bank_addr_s1[gb*INDEX_W+:INDEX_W]),
          .wdata(buf_bank_wdata_s1[gb*CELL_DATA_W+:CELL_DATA_W]),
          .rdata(buf_bank_rdata[gb*CELL_DATA_W+:CELL_DATA_W])
      );
    end
  endgenerate

  // READ STAGE 2
  reg [B*O-1:0] buf_rd_lane_s2;
  reg [B*ROB_W-1:0] buf_rd_tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_lane_s2 <= {(B * O) {1'b0}};
    end else begin
      buf_rd_lane_s2 <= buf_rd_lane_s1;
    end
  end

  always @(posedge clk) begin
    buf_rd_tag_s2 <= buf_rd_tag_s1;
  end

  // READ CROSSBAR
  reg [O-1:0] buf_ret_valid_s2;
  reg [O*ROB_W-1:0] buf_ret_tag_s2;
  reg [O*CELL_DATA_W-1:0] buf_ret_data_s2;

  always @(*) begin
    buf_ret_valid_s2 = {O{1'b0}};
    buf_ret_tag_s2   = {(O * ROB_W) {1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] = {CELL_DATA_W{1'b0}};
      for (b = 0; b < B; b = b + 1) begin
        if (buf_rd_lane_s2[b*O+o]) begin
          buf_ret_valid_s2[o] = 1'b1;
        end
        buf_ret_tag_s2[o*ROB_W+:ROB_W] = buf_ret_tag_s2[o*ROB_W+:ROB_W] |
            ({ROB_W{buf_rd_lane_s2[b*O+o]}} & buf_rd_tag_s2[b*ROB_W+:ROB_W]);
        buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] =
            buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] |
            ({CELL_DATA_W{buf_rd_lane_s2[b*O+o]}} & buf_bank_rdata[b*CELL_DATA_W+:CELL_DATA_W]);
      end
    end
  end

  // RETURN REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_ret_valid <= {O{1'b0}};
    end else begin
      buf_rd_ret_valid <= buf_ret_valid_s2;
    end
  end

  always @(posedge clk) begin
    buf_rd_ret_tag  <= buf_ret_tag_s2;
    buf_rd_ret_data <= buf_ret_data_s2;
  end

endmodule
