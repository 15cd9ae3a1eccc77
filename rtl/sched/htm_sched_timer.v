// Fires in the first cycle in which the timebase reaches a 64-bit target.
module htm_sched_timer (
    clk,
    rst_n,
    timebase_ns,
    tmr_target,
    tmr_target_ok,
    tmr_fire,
    tmr_late
);

  localparam TIME_W = 64;
  localparam HALF_W = 32;
  localparam ARM_NS = 64;  // the live compare takes over this close to the target
  localparam LIVE_W = 8;  // live compare width, covers -128..127 ns around the target
  localparam SETTLE_CYCLES = 6;
  localparam SETTLE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [TIME_W-1:0] tmr_target;  // stable while tmr_target_ok is high
  input wire tmr_target_ok;  // low for at least one cycle whenever the target changes
  output wire tmr_fire;  // comb, first cycle at or past the target
  output wire tmr_late;  // fire came from the slow compare, the target had passed

  // SAMPLED TIME AND TARGET
  reg  [  TIME_W-1:0] tmr_tb_s1;
  reg  [  TIME_W-1:0] tmr_target_s1;
  reg  [  HALF_W-1:0] tmr_arm_lo_s1;
  reg                 tmr_arm_borrow_s1;
  reg  [  HALF_W-1:0] tmr_arm_hi_s2;
  reg                 tmr_arm_under_s2;
  reg  [  HALF_W-1:0] tmr_arm_lo_s2;

  // HALF COMPARES
  reg                 tmr_arm_hi_gt_s2;
  reg                 tmr_arm_hi_eq_s2;
  reg                 tmr_arm_lo_ge_s2;
  reg                 tmr_past_hi_gt_s2;
  reg                 tmr_past_hi_eq_s2;
  reg                 tmr_past_lo_ge_s2;
  reg                 tmr_armed_q;
  reg                 tmr_past_q;
  reg  [SETTLE_W-1:0] tmr_settle_q;
  reg                 tmr_done_q;

  wire [  LIVE_W-1:0] tmr_live_diff = timebase_ns[LIVE_W-1:0] - tmr_target[LIVE_W-1:0];
  wire                tmr_live_ge = !tmr_live_diff[LIVE_W-1];
  wire                tmr_ready = tmr_target_ok && (tmr_settle_q == SETTLE_CYCLES[SETTLE_W-1:0]);

  // ARM THRESHOLD
  // The threshold is the target minus ARM_NS, subtracted in two halves.
  always @(posedge clk) begin
    tmr_tb_s1 <= timebase_ns;
    tmr_target_s1 <= tmr_target;
    {tmr_arm_borrow_s1, tmr_arm_lo_s1} <= {1'b0, tmr_target[HALF_W-1:0]} - ARM_NS;
    {tmr_arm_under_s2, tmr_arm_hi_s2} <= {1'b0, tmr_target_s1[TIME_W-1:HALF_W]} - tmr_arm_borrow_s1;
    tmr_arm_lo_s2 <= tmr_arm_lo_s1;
    tmr_arm_hi_gt_s2 <= tmr_tb_s1[TIME_W-1:HALF_W] > tmr_arm_hi_s2;
    tmr_arm_hi_eq_s2 <= tmr_tb_s1[TIME_W-1:HALF_W] == tmr_arm_hi_s2;
    tmr_arm_lo_ge_s2 <= tmr_tb_s1[HALF_W-1:0] >= tmr_arm_lo_s2;
    tmr_past_hi_gt_s2 <= tmr_tb_s1[TIME_W-1:HALF_W] > tmr_target_s1[TIME_W-1:HALF_W];
    tmr_past_hi_eq_s2 <= tmr_tb_s1[TIME_W-1:HALF_W] == tmr_target_s1[TIME_W-1:HALF_W];
    tmr_past_lo_ge_s2 <= tmr_tb_s1[HALF_W-1:0] >= tmr_target_s1[HALF_W-1:0];
  end

  // ARMED AND PAST FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_armed_q  <= 1'b0;
      tmr_past_q   <= 1'b0;
      tmr_settle_q <= {SETTLE_W{1'b0}};
      tmr_done_q   <= 1'b0;
    end else begin
      tmr_armed_q <= tmr_arm_under_s2 || tmr_arm_hi_gt_s2 || (tmr_arm_hi_eq_s2 && tmr_arm_lo_ge_s2);
      tmr_past_q <= tmr_past_hi_gt_s2 || (tmr_past_hi_eq_s2 && tmr_past_lo_ge_s2);
      if (!tmr_target_ok) begin
        tmr_settle_q <= {SETTLE_W{1'b0}};
        tmr_done_q   <= 1'b0;
      end else begin
        if (!tmr_ready) begin
          tmr_settle_q <= tmr_settle_q + 1'b1;
        end
        if (tmr_fire) begin
          tmr_done_q <= 1'b1;
        end
      end
    end
  end

  // FIRE
  // Once armed the target is less than 128 ns away, so the low bits of the live timebase decide.
  assign tmr_fire = tmr_ready && !tmr_done_q && (tmr_past_q || (tmr_armed_q && tmr_live_ge));
  assign tmr_late = tmr_past_q;

endmodule
