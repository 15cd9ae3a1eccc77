module htm_sched_sva (
    clk,
    rst_n,
    csr_commit_pending,
    sched_commit_done,
    sched_thr_load,
    sched_ev_commit,
    sched_running,
    sched_slot,
    sched_act_num_slots,
    sched_drn_running,
    sched_drn_boundary,
    sched_drn_cur_valid,
    sched_drn_cur_row,
    sched_drn_cur_deadline,
    sched_drn_next_locked,
    sched_drn_next_valid,
    sched_drn_next_row,
    sched_drn_next_deadline,
    sched_drn_hb_rows,
    sched_csr_busy,
    csr_sch_rd,
    timebase_ns,
    csr_epoch_shadow,
    csr_handback_ns,
    shadow_slot0,
    act_remap_q,
    sch_wait_q,
    sch_start_q,
    sch_enter_wait
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [2:0] csr_commit_pending;
  input wire [2:0] sched_commit_done;
  input wire sched_thr_load;
  input wire sched_ev_commit;
  input wire sched_running;
  input wire [SLOT_W-1:0] sched_slot;
  input wire [6:0] sched_act_num_slots;
  input wire sched_drn_running;
  input wire sched_drn_boundary;
  input wire [NUM_PORTS-1:0] sched_drn_cur_valid;
  input wire [NUM_PORTS*ROW_W-1:0] sched_drn_cur_row;
  input wire [TIME_W-1:0] sched_drn_cur_deadline;
  input wire sched_drn_next_locked;
  input wire [NUM_PORTS-1:0] sched_drn_next_valid;
  input wire [NUM_PORTS*ROW_W-1:0] sched_drn_next_row;
  input wire [TIME_W-1:0] sched_drn_next_deadline;
  input wire [NUM_DESTS-1:0] sched_drn_hb_rows;
  input wire sched_csr_busy;
  input wire csr_sch_rd;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [15:0] csr_handback_ns;
  input wire [SLOT_ENTRY_W-1:0] shadow_slot0;
  input wire [NUM_DESTS*ROW_W-1:0] act_remap_q;
  input wire sch_wait_q;
  input wire [TIME_W-1:0] sch_start_q;
  input wire sch_enter_wait;

  // SCHEDULE COPY
  // The copy starts in the cycle after the boundary cycle. A held access reads again in the
  // first cycle without it and completes in the next, by SCHED_COPY_CYCLES after the boundary.
  a_copy_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sched_csr_busy
  ) |-> ##[1:SCHED_COPY_CYCLES-3] !sched_csr_busy);
  // Register reads leave every other cycle of the copy to it. A read in the last copy cycle may
  // be followed by the re-read of a held access, which falls after the copy.
  a_register_port_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_sch_rd && sched_csr_busy) |=>
      !(csr_sch_rd && sched_csr_busy));

  // HANDBACK ROWS
  // The rows of the current slot stay in the handback rows until it ends.
  genvar h;
  generate
    for (h = 0; h < NUM_PORTS; h = h + 1) begin : g_hb
      a_hb_current :
      assert property (@(posedge clk) disable iff (!rst_n)
        (sched_drn_running && sched_drn_cur_valid[h] && !sched_drn_boundary) |->
        sched_drn_hb_rows[sched_drn_cur_row[h*ROW_W+:ROW_W]]);
    end
  endgenerate

  // START OF A SCHEDULE
  // From the cycle a schedule commit is seen with no schedule running until slot 0 begins, the
  // rows that shadow slot 0 serves under the active remap are handed back while its start is
  // inside the handback lead. The 16 ns allow for the age of the timebase the design compares.
  function automatic logic [NUM_DESTS-1:0] slot_rows(input logic [SLOT_ENTRY_W-1:0] entry,
                                                     input logic [NUM_DESTS*ROW_W-1:0] remap);
    logic [NUM_DESTS-1:0] rows;
    int dest;
    rows = '0;
    for (int u = 0; u < NUM_PORTS; u++) begin
      dest = int'(entry[NS_W+u*SCHED_ENTRY_W+:DEST_W]);
      if (entry[NS_W+u*SCHED_ENTRY_W+DEST_W] && dest < NUM_DESTS)
        rows[remap[dest*ROW_W+:ROW_W]] = 1'b1;
    end
    return rows;
  endfunction

  wire [TIME_W-1:0] start_time = sch_wait_q ? sch_start_q : csr_epoch_shadow;
  wire [TIME_W-1:0] start_lead = TIME_W'(csr_handback_ns) + TIME_W'(HB_MARGIN_NS);
  wire [NUM_DESTS-1:0] start_rows = slot_rows(shadow_slot0, act_remap_q);
  wire start_inside = (sch_wait_q || sch_enter_wait) && (start_time + 64'd16 <= timebase_ns + start_lead);

  logic [15:0] lead_d1;
  logic [15:0] lead_d2;
  logic [15:0] lead_d3;

  always @(posedge clk) begin
    lead_d1 <= csr_handback_ns;
    lead_d2 <= lead_d1;
    lead_d3 <= lead_d2;
  end

  wire lead_settled = (csr_handback_ns == lead_d1) && (lead_d1 == lead_d2) && (lead_d2 == lead_d3);

  a_hb_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_inside && lead_settled |=>
      ((sched_drn_hb_rows & $past(
      start_rows
  )) == $past(
      start_rows
  )));
  c_hb_start :
  cover property (@(posedge clk) disable iff (!rst_n) sch_enter_wait && start_inside && (start_rows != '0));

  // COMMITS
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_commit_done & ~csr_commit_pending) == 3'd0);
  a_ev_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ev_commit == (|sched_commit_done));
  a_thr_load :
  assert property (@(posedge clk) disable iff (!rst_n) sched_thr_load == sched_commit_done[2]);

  // SLOTS
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) sched_running == sched_drn_running);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) sched_running |-> ({1'b0, sched_slot} < sched_act_num_slots));
  a_boundary_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sched_drn_boundary |=> !sched_drn_boundary);
  a_cur_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 !sched_drn_boundary |-> ($stable(
      sched_drn_cur_valid
  ) && $stable(
      sched_drn_cur_row
  ) && $stable(
      sched_drn_cur_deadline
  )));
  a_stopped_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !sched_drn_running |-> (sched_drn_cur_valid == '0));

  // LOCKED NEXT SLOT
  a_locked_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_drn_next_locked && sched_drn_running) |=>
      (sched_drn_next_locked || sched_drn_boundary));
  a_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_drn_next_locked && sched_drn_running) ##1
      sched_drn_next_locked |-> ($stable(
      sched_drn_next_valid
  ) && $stable(
      sched_drn_next_row
  ) && $stable(
      sched_drn_next_deadline
  )));
  a_locked_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sched_drn_next_locked ##1 sched_drn_boundary |->
      (sched_drn_cur_valid == $past(
      sched_drn_next_valid
  )) && (sched_drn_cur_row == $past(
      sched_drn_next_row
  )) && (sched_drn_cur_deadline == $past(
      sched_drn_next_deadline
  )));

  // DUPLICATE ROWS
  genvar a;
  genvar b;
  generate
    for (a = 0; a < NUM_PORTS; a = a + 1) begin : g_a
      for (b = a + 1; b < NUM_PORTS; b = b + 1) begin : g_b
        a_no_dup :
        assert property (@(posedge clk) disable iff (!rst_n) (sched_drn_cur_valid[a] && sched_drn_cur_valid[b]) |->
            (sched_drn_cur_row[a*ROW_W+:ROW_W] != sched_drn_cur_row[b*ROW_W+:ROW_W]));
      end
    end
  endgenerate

endmodule

bind htm_sched htm_sched_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_sched_sva (.*);
