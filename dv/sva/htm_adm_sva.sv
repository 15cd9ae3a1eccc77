module htm_adm_sva (
    clk,
    rst_n,
    adm_ing_admit_sop,
    adm_ing_admit_cell,
    adm_ing_lossless,
    csr_thr_shadow,
    sched_thr_load,
    adm_thr_active,
    csr_pause_quanta,
    pfc_xoff,
    pfc_quanta,
    adm_ev_xoff_rise,
    total_shared_q,
    chg_shared_count,
    take_total_t2,
    use_wait_q
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam int P = NUM_PORTS;
  localparam int RefN = REF_LANES;
  localparam int RcntW = $clog2(RefN + 1);
  localparam int PcntW = $clog2(P + 1);
  localparam int TotalW = CNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [P*NUM_CLASSES-1:0] adm_ing_admit_sop;
  input wire [P*NUM_CLASSES-1:0] adm_ing_admit_cell;
  input wire [NUM_CLASSES-1:0] adm_ing_lossless;
  input wire [THR_BUS_W-1:0] csr_thr_shadow;
  input wire sched_thr_load;
  input wire [THR_BUS_W-1:0] adm_thr_active;
  input wire [NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;
  input wire [P*NUM_CLASSES-1:0] pfc_xoff;
  input wire [P*NUM_CLASSES*QUANTA_W-1:0] pfc_quanta;
  input wire [P-1:0] adm_ev_xoff_rise;
  input wire [TotalW-1:0] total_shared_q;
  input wire [PcntW-1:0] chg_shared_count;
  input wire [RcntW-1:0] take_total_t2;
  input wire [2:0] use_wait_q;

  // RESET
  // A reset net that starts low has no falling edge, so the flops take the reset at the first
  // clock edge. The reset values are checked from the second edge of a reset on.
  logic reset_held_q;

  initial reset_held_q = 1'b0;

  // sampling the reset as data is the point of this flop
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) reset_held_q <= !rst_n;
  /* verilator lint_on SYNCASYNCNET */

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |->
      (pfc_xoff == '0) && (pfc_quanta == '0) && (adm_ev_xoff_rise == '0));
  a_reset_admit :
  assert property (@(posedge clk) !rst_n && reset_held_q |->
      (&adm_ing_admit_sop) && (&adm_ing_admit_cell));

  // ACTIVE THRESHOLDS
  a_thr_load :
  assert property (@(posedge clk) disable iff (!rst_n) sched_thr_load |=> adm_thr_active == $past(
      csr_thr_shadow
  ));
  a_thr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !sched_thr_load |=> $stable(adm_thr_active));
  // Admission takes up a loaded table once the pool of that table is ready.
  a_lossless_flags :
  assert property (@(posedge clk) disable iff (!rst_n) (use_wait_q == 3'd0) |-> (adm_ing_lossless == {
    adm_thr_active[7*THR_CLASS_W], adm_thr_active[6*THR_CLASS_W], adm_thr_active[5*THR_CLASS_W],
    adm_thr_active[4*THR_CLASS_W], adm_thr_active[3*THR_CLASS_W], adm_thr_active[2*THR_CLASS_W],
    adm_thr_active[1*THR_CLASS_W], adm_thr_active[0]
  }));
  a_switch_follows_load :
  assert property (@(posedge clk) disable iff (!rst_n) sched_thr_load |=> use_wait_q == 3'd5);


  // SHARED TOTAL
  a_total_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(total_shared_q) + int'(chg_shared_count) >= int'(take_total_t2));
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(total_shared_q) <= NUM_CELLS + 2 * RefN);

  // PFC PER PORT AND CLASS
  genvar gi;
  generate
    for (gi = 0; gi < P * NUM_CLASSES; gi = gi + 1) begin : g_pc
      localparam int Cls = gi % NUM_CLASSES;
      a_quanta_off :
      assert property (@(posedge clk) disable iff (!rst_n)
        !pfc_xoff[gi] |-> pfc_quanta[gi*QUANTA_W+:QUANTA_W] == '0);
      a_quanta_on :
      assert property (@(posedge clk) disable iff (!rst_n)
        pfc_xoff[gi] |-> pfc_quanta[gi*QUANTA_W+:QUANTA_W] == $past(
          csr_pause_quanta[Cls*QUANTA_W+:QUANTA_W]
      ));
      a_xoff_lossless :
      assert property (@(posedge clk) disable iff (!rst_n) pfc_xoff[gi] |-> $past(
          adm_ing_lossless[Cls], 2
      ));
    end
    for (gi = 0; gi < P; gi = gi + 1) begin : g_port
      a_rise_event :
      assert property (@(posedge clk) disable iff (!rst_n)
        adm_ev_xoff_rise[gi] == |(pfc_xoff[gi*NUM_CLASSES+:NUM_CLASSES] & ~$past(
          pfc_xoff[gi*NUM_CLASSES+:NUM_CLASSES]
      )));
    end
  endgenerate

endmodule

bind htm_adm htm_adm_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_adm_sva (.*);
