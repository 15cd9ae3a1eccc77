module htm_top_sva (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    pkt_axis_tdata,
    pkt_axis_tkeep,
    pkt_axis_tlast,
    pkt_axis_tuser,
    pkt_axis_tvalid,
    pkt_axis_tready,
    circuit_ready,
    circuit_down,
    timebase_ns,
    pfc_xoff,
    pfc_quanta,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PPROT,
    PRDATA,
    PREADY,
    PSLVERR,
    irq,
    sched_drn_idle
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS*256-1:0] s_axis_tdata;
  input wire [NUM_PORTS*32-1:0] s_axis_tkeep;
  input wire [NUM_PORTS-1:0] s_axis_tlast;
  input wire [NUM_PORTS*TUSER_IN_W-1:0] s_axis_tuser;
  input wire [NUM_PORTS-1:0] s_axis_tvalid;
  input wire [NUM_PORTS-1:0] s_axis_tready;
  input wire [NUM_PORTS*256-1:0] m_axis_tdata;
  input wire [NUM_PORTS*32-1:0] m_axis_tkeep;
  input wire [NUM_PORTS-1:0] m_axis_tlast;
  input wire [NUM_PORTS*TUSER_OUT_W-1:0] m_axis_tuser;
  input wire [NUM_PORTS-1:0] m_axis_tvalid;
  input wire [NUM_PORTS-1:0] m_axis_tready;
  input wire [255:0] pkt_axis_tdata;
  input wire [31:0] pkt_axis_tkeep;
  input wire pkt_axis_tlast;
  input wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  input wire pkt_axis_tvalid;
  input wire pkt_axis_tready;
  input wire [NUM_PORTS-1:0] circuit_ready;
  input wire [NUM_PORTS-1:0] circuit_down;
  input wire [63:0] timebase_ns;
  input wire [NUM_PORTS*8-1:0] pfc_xoff;
  input wire [NUM_PORTS*8*16-1:0] pfc_quanta;
  input wire PSEL;
  input wire PENABLE;
  input wire PWRITE;
  input wire [15:0] PADDR;
  input wire [31:0] PWDATA;
  input wire [3:0] PSTRB;
  input wire [2:0] PPROT;
  input wire [31:0] PRDATA;
  input wire PREADY;
  input wire PSLVERR;
  input wire irq;
  input wire sched_drn_idle;  // no schedule running or waiting, from inside the block

  localparam int ErrorMarker = TUSER_OUT_W - 1;

  // RESET PERIOD
  // The block leaves reset on the second edge that samples rst_n high.
  logic out_q1;
  logic out_of_reset;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      out_q1 <= 1'b0;
      out_of_reset <= 1'b0;
    end else begin
      out_q1 <= 1'b1;
      out_of_reset <= out_q1;
    end

  // rst_n joins in so that the flops' start values never count before the first reset
  wire  active = rst_n && out_of_reset;

  // OUTPUTS IN RESET
  // An internal reset net that starts low has no falling edge, so the flops take the reset at the
  // first clock edge. The outputs are checked from the second edge of a reset on.
  logic reset_held_q;

  initial reset_held_q = 1'b0;

  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) reset_held_q <= !rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // PREADY also drives reset logic inside the block; sampling it here is intended.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !active && reset_held_q |->
      s_axis_tready == '0 && m_axis_tvalid == '0 && !pkt_axis_tvalid && pfc_xoff == '0 &&
      pfc_quanta == '0 && !irq && !PREADY);
  /* verilator lint_on SYNCASYNCNET */

  // AXI4-Stream asks a master for TVALID low while reset is asserted, and lets it rise only after
  // the first edge that samples the reset released. A sink may hold TREADY high throughout.
  a_reset_inputs_quiet :
  assert property (@(posedge clk) !rst_n || !out_q1 |-> s_axis_tvalid == '0);

  a_ingress_ready :
  assert property (@(posedge clk) active |-> s_axis_tready == '1);

  // INGRESS STREAMS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_ingress
    a_hold :
    assert property (@(posedge clk) disable iff (!active)
        s_axis_tvalid[p] && !s_axis_tready[p] |=> s_axis_tvalid[p] &&
        $stable(
        s_axis_tdata[256*p+:256]
    ) && $stable(
        s_axis_tkeep[32*p+:32]
    ) && $stable(
        s_axis_tlast[p]
    ) && $stable(
        s_axis_tuser[TUSER_IN_W*p+:TUSER_IN_W]
    ));
  end

  // UPLINK STREAMS
  for (genvar u = 0; u < NUM_PORTS; u++) begin : gen_uplink
    a_hold :
    assert property (@(posedge clk) disable iff (!active)
        m_axis_tvalid[u] && !m_axis_tready[u] |=> m_axis_tvalid[u] &&
        $stable(
        m_axis_tdata[256*u+:256]
    ) && $stable(
        m_axis_tkeep[32*u+:32]
    ) && $stable(
        m_axis_tlast[u]
    ) && $stable(
        m_axis_tuser[TUSER_OUT_W*u+:TUSER_OUT_W]
    ));

    a_full_beats :
    assert property (@(posedge clk) disable iff (!active)
        m_axis_tvalid[u] && !m_axis_tlast[u] |-> m_axis_tkeep[32*u+:32] == '1);

    a_marker_on_last :
    assert property (@(posedge clk) disable iff (!active)
        m_axis_tvalid[u] && m_axis_tuser[TUSER_OUT_W*u+ErrorMarker] |-> m_axis_tlast[u]);

    a_last_keep :
    assert property (@(posedge clk) disable iff (!active)
        m_axis_tvalid[u] && m_axis_tlast[u] && !m_axis_tuser[TUSER_OUT_W*u+ErrorMarker] |->
        m_axis_tkeep[32*u] && ((m_axis_tkeep[32*u+:32] & (m_axis_tkeep[32*u+:32] + 32'd1)) == 0));
  end

  // PACKET-PATH STREAM
  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!active)
      pkt_axis_tvalid && !pkt_axis_tready |=> pkt_axis_tvalid && $stable(
      pkt_axis_tdata
  ) && $stable(
      pkt_axis_tkeep
  ) && $stable(
      pkt_axis_tlast
  ) && $stable(
      pkt_axis_tuser
  ));

  a_pkt_full_beats :
  assert property (@(posedge clk) disable iff (!active)
      pkt_axis_tvalid && !pkt_axis_tlast |-> pkt_axis_tkeep == '1);

  a_pkt_marker_on_last :
  assert property (@(posedge clk) disable iff (!active)
      pkt_axis_tvalid && pkt_axis_tuser[ErrorMarker] |-> pkt_axis_tlast);

  // APB4
  a_apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!active) $rose(
      PENABLE
  ) |-> PSEL && $past(
      PSEL && !PENABLE
  ));

  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!active) PSEL && !PENABLE |=> PSEL && PENABLE);

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!active)
      PSEL && PENABLE && !PREADY |=> PSEL && PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  ) && $stable(
      PPROT
  ));

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!active) PSEL && !PENABLE |=> $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  ));

  // Only a schedule shadow entry or a COMMIT write may wait, for the copy after a schedule commit.
  // PADDR[1:0] is ignored, and words above NUM_PORTS of a slot are unmapped.
  wire apb_shadow_entry = (PADDR[15:13] == 3'b010) && (PADDR[6:2] <= NUM_PORTS);
  wire apb_commit_write = PWRITE && (PADDR[15:2] == 14'h0004);

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!active) PSEL && PENABLE &&
      !(apb_shadow_entry || apb_commit_write) |-> PREADY);
  a_apb_wait_bounded :
  assert property (@(posedge clk) disable iff (!active) PSEL && PENABLE && !PREADY |->
      ##[1:SCHED_COPY_CYCLES] PREADY);

  // PACKET-PATH STARTS AT A SCHEDULE COMMIT
  // Every access-phase cycle of a COMMIT write that sets SCHEDULE while no schedule runs or waits
  // keeps the packet path from offering a new first beat in the next 17 cycles.
  localparam int CommitStopCycles = 17;

  wire apb_sched_commit = PSEL && PENABLE && apb_commit_write && PSTRB[0] && PWDATA[0];
  logic pkt_in_frame;
  logic pkt_held;
  logic [4:0] commit_stop_left;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      pkt_in_frame <= 1'b0;
      pkt_held <= 1'b0;
      commit_stop_left <= '0;
    end else begin
      if (pkt_axis_tvalid && pkt_axis_tready) pkt_in_frame <= !pkt_axis_tlast;
      pkt_held <= pkt_axis_tvalid && !pkt_axis_tready;
      if (apb_sched_commit && sched_drn_idle) commit_stop_left <= 5'(CommitStopCycles);
      else if (commit_stop_left != '0) commit_stop_left <= commit_stop_left - 5'd1;
    end

  wire pkt_first_offered = pkt_axis_tvalid && !pkt_in_frame && !pkt_held;

  a_pkt_commit_stop :
  assert property (@(posedge clk) disable iff (!active) commit_stop_left != '0 |-> !pkt_first_offered);
  c_pkt_commit_stop :
  cover property (@(posedge clk) disable iff (!active)
      commit_stop_left == 5'(CommitStopCycles) && pkt_in_frame);

  a_apb_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!active)
      PSEL && PENABLE && PREADY && !PWRITE && PSLVERR |-> PRDATA == '0);

  a_apb_no_read_strobe :
  assert property (@(posedge clk) disable iff (!active) PSEL && !PWRITE |-> PSTRB == '0);

  // PFC
  for (genvar i = 0; i < NUM_PORTS * 8; i++) begin : gen_pfc
    a_quanta_without_xoff :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pfc_xoff[i] |-> pfc_quanta[16*i+:16] == '0);
  end

  // CIRCUIT EVENTS AND TIME
  a_time_steps :
  assert property (@(posedge clk) disable iff (!active) timebase_ns >= $past(
      timebase_ns
  ) && timebase_ns - $past(
      timebase_ns
  ) <= 64'd4);

  // COVER
  for (genvar u = 0; u < NUM_PORTS; u++) begin : gen_cover
    c_uplink_stall :
    cover property (@(posedge clk) disable iff (!active) m_axis_tvalid[u] && !m_axis_tready[u]);

    c_ready_and_down :
    cover property (@(posedge clk) disable iff (!active) circuit_ready[u] && circuit_down[u]);

    c_back_to_back :
    cover property (@(posedge clk) disable iff (!active)
        m_axis_tvalid[u] && m_axis_tready[u] && m_axis_tlast[u] |=> m_axis_tvalid[u]);
  end

  // TRUNCATED FRAME PER UPLINK
  // One cover per index, written out up to the largest build, because Verilator merges the
  // hits of a cover inside a generate loop into one point.
`define HTM_COVER_TRUNCATED(u) \
  if (NUM_PORTS > u) begin : gen_truncated_``u \
    c_truncated_``u : \
    cover property (@(posedge clk) disable iff (!active) \
        m_axis_tvalid[u] && m_axis_tready[u] && m_axis_tlast[u] && \
        m_axis_tuser[TUSER_OUT_W*u+ErrorMarker]); \
  end

  `HTM_COVER_TRUNCATED(0)
  `HTM_COVER_TRUNCATED(1)
  `HTM_COVER_TRUNCATED(2)
  `HTM_COVER_TRUNCATED(3)
  `HTM_COVER_TRUNCATED(4)
  `HTM_COVER_TRUNCATED(5)
  `HTM_COVER_TRUNCATED(6)
  `HTM_COVER_TRUNCATED(7)
  `HTM_COVER_TRUNCATED(8)
  `HTM_COVER_TRUNCATED(9)
  `HTM_COVER_TRUNCATED(10)
  `HTM_COVER_TRUNCATED(11)
  `HTM_COVER_TRUNCATED(12)
  `HTM_COVER_TRUNCATED(13)
  `HTM_COVER_TRUNCATED(14)
  `HTM_COVER_TRUNCATED(15)
`undef HTM_COVER_TRUNCATED

  c_packet_path_frame :
  cover property (@(posedge clk) disable iff (!active)
      pkt_axis_tvalid && pkt_axis_tready && pkt_axis_tlast);

  c_xoff :
  cover property (@(posedge clk) disable iff (!active) $rose(|pfc_xoff));

  c_slverr :
  cover property (@(posedge clk) PSEL && PENABLE && PREADY && PSLVERR);

  c_irq :
  cover property (@(posedge clk) disable iff (!active) irq);

endmodule

bind htm_top htm_top_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_top_sva (.*);
