// Shared cell buffer banks behind registered write and read crossbars.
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
  localparam Q = NUM_PAIRS;
  localparam GROUP_BANKS = 4;
  localparam G = B / GROUP_BANKS;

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
  integer q;
  integer b;
  integer g;
  integer o;
  genvar gb;

  // WRITE PORT REGISTERS
  // The bank of each write is decoded before the port register, so the group crossbar starts from
  // one-hot selects.
  reg [P*B-1:0] buf_wr_hit;
  reg [P*B-1:0] buf_wr_bank_w1;
  reg [P*INDEX_W-1:0] buf_wr_index_w1;
  reg [P*CELL_DATA_W-1:0] buf_wr_data_w1;

  always @(*) begin
    for (p = 0; p < P; p = p + 1) begin
      for (b = 0; b < B; b = b + 1) begin
        buf_wr_hit[p*B+b] = ing_buf_wr_valid[p] &&
            (ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W] == b[BANK_W-1:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_bank_w1 <= {(P * B) {1'b0}};
    end else begin
      buf_wr_bank_w1 <= buf_wr_hit;
    end
  end

  // The wide registers of both crossbars load in every cycle, because an enable would fan out to
  // hundreds of flops spread over the buffer. Their contents matter only under a valid bit.
  always @(posedge clk) begin
    for (p = 0; p < P; p = p + 1) begin
      buf_wr_index_w1[p*INDEX_W+:INDEX_W] <= ing_buf_wr_cell[p*CELL_W+:INDEX_W];
    end
    buf_wr_data_w1 <= ing_buf_wr_data;
  end

  // WRITE CROSSBAR INTO THE GROUPS
  // Each group of four banks holds one register per bank pair. A pair is written by at most one port
  // a cycle, its owner or the port it was lent to, so one lane per pair is enough.
  reg [Q-1:0] buf_pair_valid;
  reg [Q-1:0] buf_pair_high;  // odd bank of the pair
  reg [Q*INDEX_W-1:0] buf_pair_index;
  reg [Q*CELL_DATA_W-1:0] buf_pair_data;
  reg buf_pair_hit;

  always @(*) begin
    buf_pair_valid = {Q{1'b0}};
    buf_pair_high  = {Q{1'b0}};
    buf_pair_index = {(Q * INDEX_W) {1'b0}};
    for (q = 0; q < Q; q = q + 1) begin
      buf_pair_data[q*CELL_DATA_W+:CELL_DATA_W] = {CELL_DATA_W{1'b0}};
      for (p = 0; p < P; p = p + 1) begin
        buf_pair_hit = buf_wr_bank_w1[p*B+2*q] || buf_wr_bank_w1[p*B+2*q+1];
        if (buf_pair_hit) begin
          buf_pair_valid[q] = 1'b1;
        end
        buf_pair_high[q] = buf_pair_high[q] | buf_wr_bank_w1[p*B+2*q+1];
        buf_pair_index[q*INDEX_W+:INDEX_W] = buf_pair_index[q*INDEX_W+:INDEX_W] |
            ({INDEX_W{buf_pair_hit}} & buf_wr_index_w1[p*INDEX_W+:INDEX_W]);
        buf_pair_data[q*CELL_DATA_W+:CELL_DATA_W] = buf_pair_data[q*CELL_DATA_W+:CELL_DATA_W] |
            ({CELL_DATA_W{buf_pair_hit}} & buf_wr_data_w1[p*CELL_DATA_W+:CELL_DATA_W]);
      end
    end
  end

  // GROUP REGISTERS
  reg [Q-1:0] buf_wr_valid_w2;
  reg [Q-1:0] buf_wr_high_w2;
  reg [Q*INDEX_W-1:0] buf_wr_index_w2;
  reg [Q*CELL_DATA_W-1:0] buf_wr_data_w2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_valid_w2 <= {Q{1'b0}};
    end else begin
      buf_wr_valid_w2 <= buf_pair_valid;
    end
  end

  always @(posedge clk) begin
    buf_wr_high_w2  <= buf_pair_high;
    buf_wr_index_w2 <= buf_pair_index;
    buf_wr_data_w2  <= buf_pair_data;
  end

  // BANK WRITE SELECT
  reg [B-1:0] buf_bank_we;

  always @(*) begin
    for (b = 0; b < B; b = b + 1) begin
      buf_bank_we[b] = buf_wr_valid_w2[b/2] && (buf_wr_high_w2[b/2] == b[0]);
    end
  end

  // BANK INPUT REGISTERS
  // The read path issues no read to a bank whose write is in this stage.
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

  always @(posedge clk) begin
    for (b = 0; b < B; b = b + 1) begin
      buf_bank_addr_s1[b*INDEX_W+:INDEX_W] <= buf_bank_we[b] ?
          buf_wr_index_w2[(b/2)*INDEX_W+:INDEX_W] : rd_buf_rd_index[b*INDEX_W+:INDEX_W];
      buf_bank_wdata_s1[b*CELL_DATA_W+:CELL_DATA_W] <= buf_wr_data_w2[(b/2)*CELL_DATA_W+:CELL_DATA_W];
    end
  end

  // READ LANE AND TAG PIPELINE
  // The output lane of each read travels one-hot beside its bank.
  reg [B*O-1:0] buf_rd_lane_s1;
  reg [B*O-1:0] buf_rd_lane_s2;
  reg [B*O-1:0] buf_rd_lane_s3;
  reg [B*ROB_W-1:0] buf_rd_tag_s1;
  reg [B*ROB_W-1:0] buf_rd_tag_s2;
  reg [B*ROB_W-1:0] buf_rd_tag_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_lane_s1 <= {(B * O) {1'b0}};
      buf_rd_lane_s2 <= {(B * O) {1'b0}};
      buf_rd_lane_s3 <= {(B * O) {1'b0}};
    end else begin
      for (b = 0; b < B; b = b + 1) begin
        for (o = 0; o < O; o = o + 1) begin
          buf_rd_lane_s1[b*O+o] <= rd_buf_rd_valid[b] &&
              (rd_buf_rd_out[b*OUT_W+:OUT_W] == o[OUT_W-1:0]);
        end
      end
      buf_rd_lane_s2 <= buf_rd_lane_s1;
      buf_rd_lane_s3 <= buf_rd_lane_s2;
    end
  end

  always @(posedge clk) begin
    buf_rd_tag_s1 <= rd_buf_rd_tag;
    buf_rd_tag_s2 <= buf_rd_tag_s1;
    buf_rd_tag_s3 <= buf_rd_tag_s2;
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

  // MACRO OUTPUT REGISTERS
  reg [B*CELL_DATA_W-1:0] buf_rd_data_s3;

  always @(posedge clk) begin
    buf_rd_data_s3 <= buf_bank_rdata;
  end

  // READ CROSSBAR, BANKS OF A GROUP
  reg [G*O-1:0] buf_grp_valid;
  reg [G*O*ROB_W-1:0] buf_grp_tag;
  reg [G*O*CELL_DATA_W-1:0] buf_grp_data;
  reg buf_grp_hit;

  always @(*) begin
    buf_grp_valid = {(G * O) {1'b0}};
    buf_grp_tag   = {(G * O * ROB_W) {1'b0}};
    for (g = 0; g < G; g = g + 1) begin
      for (o = 0; o < O; o = o + 1) begin
        buf_grp_data[(g*O+o)*CELL_DATA_W+:CELL_DATA_W] = {CELL_DATA_W{1'b0}};
        for (b = g * GROUP_BANKS; b < (g + 1) * GROUP_BANKS; b = b + 1) begin
          buf_grp_hit = buf_rd_lane_s3[b*O+o];
          if (buf_grp_hit) begin
            buf_grp_valid[g*O+o] = 1'b1;
          end
          buf_grp_tag[(g*O+o)*ROB_W+:ROB_W] = buf_grp_tag[(g*O+o)*ROB_W+:ROB_W] |
              ({ROB_W{buf_grp_hit}} & buf_rd_tag_s3[b*ROB_W+:ROB_W]);
          buf_grp_data[(g*O+o)*CELL_DATA_W+:CELL_DATA_W] =
              buf_grp_data[(g*O+o)*CELL_DATA_W+:CELL_DATA_W] |
              ({CELL_DATA_W{buf_grp_hit}} & buf_rd_data_s3[b*CELL_DATA_W+:CELL_DATA_W]);
        end
      end
    end
  end

  // GROUP OUTPUT REGISTERS
  reg [G*O-1:0] buf_rd_valid_s4;
  reg [G*O*ROB_W-1:0] buf_rd_tag_s4;
  reg [G*O*CELL_DATA_W-1:0] buf_rd_data_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_valid_s4 <= {(G * O) {1'b0}};
    end else begin
      buf_rd_valid_s4 <= buf_grp_valid;
    end
  end

  always @(posedge clk) begin
    buf_rd_tag_s4  <= buf_grp_tag;
    buf_rd_data_s4 <= buf_grp_data;
  end

  // READ CROSSBAR, GROUPS
  reg [O-1:0] buf_ret_valid_s2;  // second select level
  reg [O*ROB_W-1:0] buf_ret_tag_s2;
  reg [O*CELL_DATA_W-1:0] buf_ret_data_s2;
  reg buf_ret_hit;

  always @(*) begin
    buf_ret_valid_s2 = {O{1'b0}};
    buf_ret_tag_s2   = {(O * ROB_W) {1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] = {CELL_DATA_W{1'b0}};
      for (g = 0; g < G; g = g + 1) begin
        buf_ret_hit = buf_rd_valid_s4[g*O+o];
        if (buf_ret_hit) begin
          buf_ret_valid_s2[o] = 1'b1;
        end
        buf_ret_tag_s2[o*ROB_W+:ROB_W] = buf_ret_tag_s2[o*ROB_W+:ROB_W] |
            ({ROB_W{buf_ret_hit}} & buf_rd_tag_s4[(g*O+o)*ROB_W+:ROB_W]);
        buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] = buf_ret_data_s2[o*CELL_DATA_W+:CELL_DATA_W] |
            ({CELL_DATA_W{buf_ret_hit}} & buf_rd_data_s4[(g*O+o)*CELL_DATA_W+:CELL_DATA_W]);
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
