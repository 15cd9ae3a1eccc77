module htm_csr_sva (
    clk,
    rst_n,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PREADY,
    PSLVERR,
    PRDATA,
    irq,
    csr_commit_pending,
    sched_commit_done,
    csr_sch_wr,
    sched_csr_busy,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    csr_thr_shadow,
    commit_set,
    err_status_q,
    err_enable_q,
    apb_access,
    acc_thr_refused,
    dec_write_q,
    dec_mapped_q,
    res_sum_q,
    res_rest_q
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam int RemapW = NUM_DESTS * ROW_W;
  localparam int TblSched = 0;
  localparam int TblRemap = 1;
  localparam int TblThr = 2;

  input wire clk;
  input wire rst_n;
  input wire PSEL;
  input wire PENABLE;
  input wire PWRITE;
  input wire [15:0] PADDR;
  input wire [31:0] PWDATA;
  input wire [3:0] PSTRB;
  input wire PREADY;
  input wire PSLVERR;
  input wire [31:0] PRDATA;
  input wire irq;
  input wire [2:0] csr_commit_pending;
  input wire [2:0] sched_commit_done;
  input wire csr_sch_wr;
  input wire sched_csr_busy;
  input wire [6:0] csr_num_slots_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [NS_W-1:0] csr_guard_shadow;
  input wire [RemapW-1:0] csr_remap_shadow;
  input wire [THR_BUS_W-1:0] csr_thr_shadow;
  input wire [2:0] commit_set;
  input wire [31:0] err_status_q;
  input wire [31:0] err_enable_q;
  input wire apb_access;
  input wire acc_thr_refused;
  input wire dec_write_q;
  input wire dec_mapped_q;
  input wire [THR_W+CLASS_W-1:0] res_sum_q;
  input wire [NUM_CLASSES*(THR_W+CLASS_W)-1:0] res_rest_q;

  // The running sum of reserved headroom matches the shadow table.
  function automatic int shadow_reserved(input logic [THR_BUS_W-1:0] table_bus);
    int sum = 0;
    for (int c = 0; c < NUM_CLASSES; c++)
    if (table_bus[c*THR_CLASS_W+THR_LOSSLESS_LSB])
      sum += int'(table_bus[c*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W]);
    return sum;
  endfunction

  a_reserved_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(res_sum_q) == shadow_reserved(
      csr_thr_shadow
  ));

  // The sum less each class, registered a cycle ahead, is current in every access phase.
  function automatic bit rest_current(input logic [THR_BUS_W-1:0] table_bus,
                                      input logic [NUM_CLASSES*(THR_W+CLASS_W)-1:0] rest);
    int sum = shadow_reserved(table_bus);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int term = table_bus[c*THR_CLASS_W+THR_LOSSLESS_LSB] ?
          int'(table_bus[c*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W]) : 0;
      if (int'(rest[c*(THR_W+CLASS_W)+:(THR_W+CLASS_W)]) != sum - term) return 0;
    end
    return 1;
  endfunction

  a_rest_current :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> rest_current(
      csr_thr_shadow, res_rest_q
  ));

  // APB HANDSHAKE
  // Zero wait states leave a cycle between two access phases, which the reservation sum needs.
  a_access_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |=> !apb_access);
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !PREADY);

  // Only a schedule shadow access or a COMMIT write waits, and only for the schedule copy.
  a_wait_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && !PREADY) |-> PSEL && PENABLE &&
      ((PADDR[15:13] == 3'b010) || (PWRITE && (PADDR[15:2] == 14'h4))));
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (PSEL && PENABLE && !PREADY) |->
      ##[1:SCHED_COPY_CYCLES] PREADY);
  a_wait_for_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (PSEL && PENABLE && !PREADY) |->
      (sched_csr_busy || $past(
      sched_csr_busy
  )));
  // A reset net that starts low has no falling edge, so the flops take the reset at the first
  // clock edge. The reset values are checked from the second edge of a reset on.
  logic reset_held_q;

  initial reset_held_q = 1'b0;

  // sampling the reset as data is the point of this flop
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) reset_held_q <= !rst_n;
  /* verilator lint_on SYNCASYNCNET */

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !irq && (csr_commit_pending == 3'b000));
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |-> PSEL && PENABLE);
  a_read_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (PSEL && PENABLE && (dec_write_q || !dec_mapped_q)) |-> PRDATA == 32'd0);

  // The address is decoded in the setup phase, so it must hold into the access phase.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    (PSEL && !PENABLE) |=> PSEL && PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  ));
  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_access && !dec_mapped_q) |-> PSLVERR);
  a_refused_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_access && acc_thr_refused) |-> PSLVERR && (commit_set == 3'b000));

  // COMMITS
  genvar gi;
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_commit
      a_done_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
        (sched_commit_done[gi] && !commit_set[gi]) |=> !csr_commit_pending[gi]);
      a_set_by_write :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          csr_commit_pending[gi]
      ) |-> $past(
          commit_set[gi]
      ));
    end
  endgenerate

  // A shadow whose commit is pending does not change.
  a_thr_still :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      csr_commit_pending[TblThr]
  ) |-> $stable(
      csr_thr_shadow
  ));
  a_remap_still :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      csr_commit_pending[TblRemap]
  ) |-> $stable(
      csr_remap_shadow
  ));
  a_sched_still :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      csr_commit_pending[TblSched]
  ) |-> !csr_sch_wr && $stable(
      csr_num_slots_shadow
  ) && $stable(
      csr_epoch_shadow
  ) && $stable(
      csr_guard_shadow
  ));

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(err_status_q & err_enable_q));
  a_apb_error_bit :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_access && PSLVERR) |=> err_status_q[3]);

endmodule

bind htm_csr htm_csr_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_csr_sva (
    .*,
    .res_sum_q (u_res.res_sum_q),
    .res_rest_q(u_res.res_rest_q)
);
