// Fires in the first cycle in which the timebase reaches a 64-bit time less a lead.
module htm_sched_alarm (
    clk,
    rst_n,
    timebase_ns,
    alm_base,
    alm_lead,
    alm_base_ok,
    alm_base_new,
    alm_fire
);

  localparam TIME_W = 64;
  localparam HALF_W = 32;
  localparam QUARTER_W = 16;
  localparam LEAD_W = 17;
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLED = 4;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [TIME_W-1:0] alm_base;
  input wire [LEAD_W-1:0] alm_lead;
  input wire alm_base_ok;
  input wire alm_base_new;  // pulse, the base changes at the end of this cycle
  output wire alm_fire;  // comb

  reg [LEAD_W-1:0] alm_lead_q;
  reg [TIME_W-1:0] alm_base_q;
  reg [QUARTER_W:0] sub_a_s1;  // bits 15:0 and borrow
  reg [LEAD_W-QUARTER_W-1:0] sub_lead_hi_s1;
  reg [QUARTER_W:0] sub_b_s2;  // bits 31:16 and borrow
  reg [QUARTER_W-1:0] sub_a_s2;
  reg [TIME_W-1:0] alm_target_q;
  reg [SETTLE_W-1:0] alm_settle_q;

  // TARGET
  // Base less lead in four stages: the base register, then 16 bits a stage and the high half
  // as a decrement.
  always @(posedge clk) begin
    alm_lead_q <= alm_lead;
    alm_base_q <= alm_base;
    sub_a_s1 <= {1'b0, alm_base_q[QUARTER_W-1:0]} - {1'b0, alm_lead_q[QUARTER_W-1:0]};
    sub_lead_hi_s1 <= alm_lead_q[LEAD_W-1:QUARTER_W];
    sub_a_s2 <= sub_a_s1[QUARTER_W-1:0];
    sub_b_s2 <= {1'b0, alm_base_q[HALF_W-1:QUARTER_W]} -
        {{(QUARTER_W - (LEAD_W - QUARTER_W)) {1'b0}}, sub_lead_hi_s1} -
        {{QUARTER_W{1'b0}}, sub_a_s1[QUARTER_W]};
    alm_target_q <= {
      alm_base_q[TIME_W-1:HALF_W] - sub_b_s2[QUARTER_W], sub_b_s2[QUARTER_W-1:0], sub_a_s2
    };
  end

  // The target is trusted four cycles after the base or the lead last changed.
  wire alm_change = alm_base_new || (alm_lead != alm_lead_q) || !alm_base_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alm_settle_q <= {SETTLE_W{1'b0}};
    end else if (alm_change) begin
      alm_settle_q <= {SETTLE_W{1'b0}};
    end else if (alm_settle_q != SETTLED) begin
      alm_settle_q <= alm_settle_q + 1'b1;
    end
  end

  // A late target fires like any other, so the late flag is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire alm_late;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_sched_timer u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timebase_ns  (timebase_ns),
      .tmr_target   (alm_target_q),
      .tmr_target_ok(alm_base_ok && !alm_change && (alm_settle_q == SETTLED)),
      .tmr_fire     (alm_fire),
      .tmr_late     (alm_late)
  );

endmodule
