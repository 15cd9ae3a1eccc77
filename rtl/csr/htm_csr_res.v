// Check of the shadow headroom reservations against MIN_SHARED for a threshold commit.
module htm_csr_res (
    clk,
    rst_n,
    csr_thr_shadow,
    res_class,
    res_cls_reg,
    res_wr,
    res_wdata,
    res_strb,
    res_refuse
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  `include "htm_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam SUM_W = THR_W + CLASS_W;
  localparam RES_W = SUM_W + 5 + 1;
  localparam [31:0] CELLS_WORD = NUM_CELLS;
  localparam [31:0] PORTS_WORD = NUM_PORTS;
  localparam [31:0] RST_SUM_WORD = 2 * RST_HEADROOM;
  localparam [31:0] RST_REST_LOSSLESS = RST_HEADROOM;
  localparam RST_REFUSE = ((NUM_PORTS * 2 * RST_HEADROOM + RST_MIN_SHARED > NUM_CELLS) && (RST_MIN_SHARED != 0)) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire [THR_BUS_W-1:0] csr_thr_shadow;
  input wire [NUM_CLASSES-1:0] res_class;  // one-hot class of the access
  input wire [2:0] res_cls_reg;
  input wire res_wr;  // threshold shadow write in this cycle
  // Only the lanes and bits of LOSSLESS and HEADROOM are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORD_W-1:0] res_wdata;
  input wire [3:0] res_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg res_refuse;

  integer k;

  // RUNNING SUM
  // The sum of HEADROOM over lossless classes follows every shadow write, and the check of
  // the reservations against MIN_SHARED is registered in the cycle after. Both are done before
  // the next APB access phase can write COMMIT. To keep the write cycle to one mux and one add,
  // the sum without each class is registered ahead of it. This relies on an access phase never
  // following another at once, which holds with zero wait states.
  reg [SUM_W-1:0] res_sum_q;
  reg [NUM_CLASSES*SUM_W-1:0] res_rest_q;  // sum less the reservation of each class

  reg [SUM_W-1:0] res_rest;
  reg [THR_W-1:0] res_old_headroom;
  reg res_old_lossless;

  always @(*) begin
    res_rest = {SUM_W{1'b0}};
    res_old_headroom = {THR_W{1'b0}};
    res_old_lossless = 1'b0;
    for (k = 0; k < NUM_CLASSES; k = k + 1) begin
      if (res_class[k]) begin
        res_rest = res_rest | res_rest_q[k*SUM_W+:SUM_W];
        res_old_headroom = res_old_headroom | csr_thr_shadow[k*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W];
        res_old_lossless = res_old_lossless | csr_thr_shadow[k*THR_CLASS_W+THR_LOSSLESS_LSB];
      end
    end
  end

  wire [THR_W-1:0] res_wr_headroom = {
    res_strb[3] ? res_wdata[31:24] : res_old_headroom[15:8],
    res_strb[2] ? res_wdata[23:16] : res_old_headroom[7:0]
  };
  wire res_wr_lossless = res_strb[0] ? res_wdata[0] : res_old_lossless;
  wire res_new_lossless = (res_cls_reg == CLS_LOSSLESS) ? res_wr_lossless : res_old_lossless;
  wire [THR_W-1:0] res_new_headroom = (res_cls_reg == CLS_ALPHA_HEADROOM) ? res_wr_headroom : res_old_headroom;
  wire [SUM_W-1:0] res_new = res_new_lossless ? {{(SUM_W - THR_W) {1'b0}}, res_new_headroom} : {SUM_W{1'b0}};

  // CHECK
  wire [THR_W-1:0] shadow_min = csr_thr_shadow[THR_MIN_LSB+:THR_W];
  wire [RES_W-1:0] shadow_need = {{(RES_W - SUM_W) {1'b0}}, res_sum_q} * PORTS_WORD[RES_W-1:0] +
      {{(RES_W - THR_W) {1'b0}}, shadow_min};
  wire shadow_refuse = (shadow_need > CELLS_WORD[RES_W-1:0]) && (shadow_min != {THR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_sum_q  <= RST_SUM_WORD[SUM_W-1:0];
      res_refuse <= (RST_REFUSE != 0);
    end else begin
      if (res_wr) begin
        res_sum_q <= res_rest + res_new;
      end
      res_refuse <= shadow_refuse;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        res_rest_q[k*SUM_W+:SUM_W] <= ((k == 3) || (k == 4)) ? RST_REST_LOSSLESS[SUM_W-1:0] : RST_SUM_WORD[SUM_W-1:0];
      end
    end else begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        res_rest_q[k*SUM_W+:SUM_W] <= res_sum_q - (csr_thr_shadow[k*THR_CLASS_W+THR_LOSSLESS_LSB] ?
            {{(SUM_W - THR_W) {1'b0}}, csr_thr_shadow[k*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W]} :
            {SUM_W{1'b0}});
      end
    end
  end

endmodule
