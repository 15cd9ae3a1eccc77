// Top-level testbench of the traffic manager; the test is chosen by +test=NAME.
`timescale 1ns / 1ps
module tb_htm_top;
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;
  import htm_tb_sb_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter int NUM_DESTS = 64;
  parameter int NUM_CELLS = 32768;
  parameter int NUM_BANKS = (2 * NUM_PORTS <= 16) ? 16 : (2 * NUM_PORTS <= 32) ? 32 : 64;

  `include "htm_defs.vh"

  localparam real HalfPeriodNs = 1.0417;

  // REGISTER ADDRESSES
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegCommit = 16'h0010;
  localparam logic [15:0] RegErrStatus = 16'h0014;
  localparam logic [15:0] RegErrEnable = 16'h0018;
  localparam logic [15:0] RegFreeCells = 16'h001C;
  localparam logic [15:0] RegEpochLo = 16'h0020;
  localparam logic [15:0] RegEpochLoAct = 16'h0060;
  localparam logic [15:0] RegTimePerByte = 16'h0030;
  localparam logic [15:0] RegPreselect = 16'h0038;
  localparam logic [15:0] RegNumSlotsAct = 16'h006C;
  localparam logic [15:0] RegClassBase = 16'h0100;
  localparam logic [15:0] RegThrBase = 16'h0200;
  localparam logic [15:0] RegThrActBase = 16'h0300;
  localparam logic [15:0] RegRemap = 16'h0800;
  localparam logic [15:0] RegRemapAct = 16'h0A00;
  localparam logic [15:0] RegSlot = 16'h4000;
  localparam logic [15:0] RegSlotAct = 16'h6000;
  localparam logic [15:0] RegPortCounters = 16'h1000;
  localparam logic [15:0] RegOutCounters = 16'h1800;
  localparam logic [15:0] RegCommits = 16'h1C00;
  localparam logic [15:0] RegDupRow = 16'h1C04;
  localparam logic [15:0] RegStarved = 16'h1C08;
  localparam int ClassStride = 16'h20;
  localparam int OffStarve = 8;
  localparam int OffPauseQuanta = 12;
  localparam int OffXoffThr = 20;
  localparam int OffAlphaHeadroom = 28;
  localparam int CommitSchedule = 1;
  localparam int CommitRemap = 2;
  localparam int CommitThresholds = 4;
  localparam int ErrDupRow = 1;
  localparam int ErrThrRefused = 2;
  localparam int ErrHeadroom = 4;
  localparam int ErrApb = 8;

  // MEASUREMENT LIMITS
  localparam int DrainStartLimit = 24;  // cycles from circuit_ready to the first beat
  localparam int SelectMarginNs = 8;  // a frame is selected only if it ends this early
  localparam int EnqueueAllowance = 64;  // cycles from a last beat end_ns its frame may be served
  localparam int XoffLatencyLimit = 32;  // cycles from the crossing ingress beat to XOFF
  localparam int UtilizationPercent = 95;

  // CLOCK, TIME AND RESET
  logic clk;
  logic rst_n;
  logic [63:0] cycle;
  logic [63:0] timebase_ns;
  logic run_q1;
  logic run_q2;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodNs) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;
  assign timebase_ns = (cycle * 25) / 12;

  // the block leaves reset on the second edge that samples rst_n high
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      run_q1 <= 1'b0;
      run_q2 <= 1'b0;
    end else begin
      run_q1 <= 1'b1;
      run_q2 <= run_q1;
    end

  // DUT SIGNALS
  logic [NUM_PORTS*256-1:0] s_axis_tdata;
  logic [NUM_PORTS*32-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS*TUSER_IN_W-1:0] s_axis_tuser;
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  wire [NUM_PORTS-1:0] s_axis_tready;
  wire [NUM_PORTS*256-1:0] m_axis_tdata;
  wire [NUM_PORTS*32-1:0] m_axis_tkeep;
  wire [NUM_PORTS-1:0] m_axis_tlast;
  wire [NUM_PORTS*TUSER_OUT_W-1:0] m_axis_tuser;
  wire [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  wire [255:0] pkt_axis_tdata;
  wire [31:0] pkt_axis_tkeep;
  wire pkt_axis_tlast;
  wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  wire pkt_axis_tvalid;
  logic pkt_axis_tready;
  logic [NUM_PORTS-1:0] circuit_ready;
  logic [NUM_PORTS-1:0] circuit_down;
  wire [NUM_PORTS*8-1:0] pfc_xoff;
  wire [NUM_PORTS*8*16-1:0] pfc_quanta;
  wire irq;
  logic PSEL;
  logic PENABLE;
  logic PWRITE;
  logic [15:0] PADDR;
  logic [31:0] PWDATA;
  logic [3:0] PSTRB;
  logic [2:0] PPROT;
  wire [31:0] PRDATA;
  wire PREADY;
  wire PSLVERR;

`ifdef HTM_GLS
  // A netlist has no parameters, and is synthesized at the size of the run
  htm_top u_dut (.*);
`else
  htm_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .pkt_axis_tdata (pkt_axis_tdata),
      .pkt_axis_tkeep (pkt_axis_tkeep),
      .pkt_axis_tlast (pkt_axis_tlast),
      .pkt_axis_tuser (pkt_axis_tuser),
      .pkt_axis_tvalid(pkt_axis_tvalid),
      .pkt_axis_tready(pkt_axis_tready),
      .circuit_ready  (circuit_ready),
      .circuit_down   (circuit_down),
      .timebase_ns    (timebase_ns),
      .pfc_xoff       (pfc_xoff),
      .pfc_quanta     (pfc_quanta),
      .PSEL           (PSEL),
      .PENABLE        (PENABLE),
      .PWRITE         (PWRITE),
      .PADDR          (PADDR),
      .PWDATA         (PWDATA),
      .PSTRB          (PSTRB),
      .PPROT          (PPROT),
      .PRDATA         (PRDATA),
      .PREADY         (PREADY),
      .PSLVERR        (PSLVERR),
      .irq            (irq)
  );
`endif

  // CONTROL OUTPUTS AFTER RESET
  // Checked on the falling edges from the release of rst_n until the block has run for a cycle,
  // so that a design started from X must bring each of them to 0 or 1 by then.
  wire [11*NUM_PORTS+4:0] control_outputs = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    pfc_xoff,
    pkt_axis_tvalid,
    pkt_axis_tlast,
    PREADY,
    PSLVERR,
    irq
  };
  int reset_exit_edges = 4;  // falling edges checked since the last release

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_exit_edges <= 0;
    end else if (reset_exit_edges < 4) begin
      check(!$isunknown(control_outputs), $sformatf(
            "control outputs unknown %0d edges after reset: %b", reset_exit_edges, control_outputs
            ));
      reset_exit_edges <= reset_exit_edges + 1;
    end
  end

  // MODELS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_mac
    htm_tb_mac #(
        .PORT   (p),
        .DEST_W (DEST_W),
        .TUSER_W(TUSER_IN_W)
    ) u_mac (
        .clk        (clk),
        .rst_n      (rst_n),
        .run        (run_q1),
        .cycle      (cycle),
        .timebase_ns(timebase_ns),
        .tdata      (s_axis_tdata[256*p+:256]),
        .tkeep      (s_axis_tkeep[32*p+:32]),
        .tlast      (s_axis_tlast[p]),
        .tuser      (s_axis_tuser[TUSER_IN_W*p+:TUSER_IN_W]),
        .tvalid     (s_axis_tvalid[p]),
        .tready     (s_axis_tready[p]),
        .xoff       (pfc_xoff[8*p+:8])
    );

    htm_tb_sink #(
        .OUTPUT (p),
        .PORT_W (PORT_W),
        .DEST_W (DEST_W),
        .TUSER_W(TUSER_OUT_W)
    ) u_sink (
        .clk        (clk),
        .rst_n      (rst_n),
        .run        (run_q1),
        .cycle      (cycle),
        .timebase_ns(timebase_ns),
        .tdata      (m_axis_tdata[256*p+:256]),
        .tkeep      (m_axis_tkeep[32*p+:32]),
        .tlast      (m_axis_tlast[p]),
        .tuser      (m_axis_tuser[TUSER_OUT_W*p+:TUSER_OUT_W]),
        .tvalid     (m_axis_tvalid[p]),
        .tready     (m_axis_tready[p])
    );
  end

  htm_tb_sink #(
      .OUTPUT (NUM_PORTS),
      .PORT_W (PORT_W),
      .DEST_W (DEST_W),
      .TUSER_W(TUSER_OUT_W)
  ) u_pkt_sink (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run_q1),
      .cycle      (cycle),
      .timebase_ns(timebase_ns),
      .tdata      (pkt_axis_tdata),
      .tkeep      (pkt_axis_tkeep),
      .tlast      (pkt_axis_tlast),
      .tuser      (pkt_axis_tuser),
      .tvalid     (pkt_axis_tvalid),
      .tready     (pkt_axis_tready)
  );

  htm_tb_optical #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS)
  ) u_optical (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run_q1),
      .cycle        (cycle),
      .circuit_ready(circuit_ready),
      .circuit_down (circuit_down)
  );

  htm_tb_apb u_apb (
      .clk    (clk),
      .PSEL   (PSEL),
      .PENABLE(PENABLE),
      .PWRITE (PWRITE),
      .PADDR  (PADDR),
      .PWDATA (PWDATA),
      .PSTRB  (PSTRB),
      .PPROT  (PPROT),
      .PRDATA (PRDATA),
      .PREADY (PREADY),
      .PSLVERR(PSLVERR)
  );

  htm_tb_pfc_monitor #(
      .NUM_PORTS (NUM_PORTS),
      .TUSER_IN_W(TUSER_IN_W)
  ) u_pfc (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .pfc_xoff     (pfc_xoff),
      .pfc_quanta   (pfc_quanta)
  );

  // TEST SETTINGS
  string test_name;
  int seed;
  longint max_cycles;
  int traffic_ns;
  int drain_limit_ns;
  int slot_ns;
  bit exact_drops;  // no buffer discard expected, so every reason is exact
  bit check_lossless;
  bit check_drain_start;
  int slots_in_schedule;
  int traffic_load;
  bit ends_with_drain;
  bit expect_packet_path;
  bit found;

  // HELPERS
  task automatic wait_ns(input longint ns);
    /*verilator no_inline_task*/
    longint end_ns;
    end_ns = longint'(timebase_ns) + ns;
    while (longint'(timebase_ns) < end_ns) @(posedge clk);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    u_apb.read_ok(addr, data);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    bit err;
    u_apb.read(addr, data, err);
    check(
        !err && (data & mask) == (expected & mask), $sformatf(
        "%s: register %h reads %h (error %0d), expected %h", what, addr, data, err, expected & mask
        ));
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data,
                              input bit expect_err, input string what);
    /*verilator no_inline_task*/
    bit err;
    u_apb.write(addr, data, err);
    check(err == expect_err, $sformatf(
          "%s: write %h to %h gave PSLVERR %0d, expected %0d", what, data, addr, err, expect_err));
  endtask

  // Reset with rst_n low for a number of cycles, released between edges.
  task automatic apply_reset(input int low_cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    #(0.3);
    rst_n = 1'b0;
    model.reset();
    sb.abandon();
    sb.reset();
    u_pfc.clear();
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait for the end of the reset period.
  task automatic wait_reset_exit();
    /*verilator no_inline_task*/
    while (!run_q2) @(posedge clk);
  endtask

  // SCHEDULE SERVING EVERY DESTINATION
  // Slot s gives uplink u the destination u x S + ((s + u) mod S), S the number of slots.
  task automatic start_default_schedule(input int duration_ns, input longint epoch_lead_ns);
    /*verilator no_inline_task*/
    int entries[NUM_PORTS];
    int slots;
    int dest;
    slots = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
    slots_in_schedule = slots;
    for (int s = 0; s < slots; s++) begin
      for (int u = 0; u < NUM_PORTS; u++) begin
        dest = u * slots + ((s + u) % slots);
        entries[u] = (dest < NUM_DESTS) ? dest : -1;
      end
      u_optical.program_slot(s, duration_ns, entries);
    end
    u_optical.program_schedule(slots, longint'(timebase_ns) + epoch_lead_ns, 100);
    u_optical.commit(CommitSchedule);
  endtask

  task automatic stop_schedule();
    /*verilator no_inline_task*/
    u_optical.program_schedule(0, 0, 100);
    u_optical.commit(CommitSchedule);
  endtask

  // Traffic from the given ports, then stop and let the frames in progress finish.
  task automatic run_traffic(input int duration_ns);
    /*verilator no_inline_task*/
    wait_ns(duration_ns);
    foreach (traffic.enable[p]) traffic.enable[p] = 0;
    wait_ns(1000);
  endtask

  // Drain end_ns every cell is back and no frame is in progress.
  task automatic drain(input int limit_ns);
    /*verilator no_inline_task*/
    logic [31:0] free_cells;
    longint end_ns;
    int quiet;
    end_ns = longint'(timebase_ns) + limit_ns;
    quiet  = 0;
    while (longint'(timebase_ns) < end_ns && quiet < 3) begin
      wait_ns(500);
      read_reg(RegFreeCells, free_cells);
      if (free_cells == NUM_CELLS && sb.idle()) quiet++;
      else quiet = 0;
    end
    check(quiet >= 3, $sformatf(
          "drain: FREE_CELLS %0d of %0d after %0d ns", free_cells, NUM_CELLS, limit_ns));
  endtask

  // COUNTERS AGAINST THE MODEL
  task automatic read_counter64(input logic [15:0] addr, output longint value);
    /*verilator no_inline_task*/
    logic [31:0] low;
    logic [31:0] high;
    read_reg(addr, low);
    read_reg(addr + 4, high);
    value = {high, low};
  endtask

  task automatic check_counters();
    /*verilator no_inline_task*/
    logic [31:0] v;
    longint bytes;
    int arrived;
    int enqueued;
    longint enqueued_bytes;
    int fate_count[fate_e];
    int left;
    int drops[NUM_DROPS];
    int drop_sum;
    int lossless_lost;
    int buffer_drops;
    int departed[NUM_OUTPUTS];

    lossless_lost = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      arrived = 0;
      enqueued = 0;
      enqueued_bytes = 0;
      left = 0;
      fate_count.delete();
      foreach (model.frames[i])
      if (model.frames[i].port == p && model.counted(
              i
          ) && model.frames[i].fate != FATE_ABORTED && model.frames[i].fate != FATE_PENDING) begin
        arrived++;
        if (!fate_count.exists(model.frames[i].fate)) fate_count[model.frames[i].fate] = 0;
        fate_count[model.frames[i].fate]++;
        if (model.frames[i].departures > 0) begin
          enqueued++;
          enqueued_bytes += model.frames[i].len;
        end else if (model.frames[i].fate == FATE_ELIGIBLE) begin
          left++;
          if (left <= 3)
            $display(
                "not seen at any output: frame %0d port %0d dest %0d class %0d len %0d, last beat in cycle %0d",
                i,
                p,
                model.frames[i].dest,
                model.frames[i].cls,
                model.frames[i].len,
                model.frames[i].arrive_last_cycle
            );
          if (model.lossless[model.frames[i].cls]) lossless_lost++;
        end
      end
      read_reg(RegPortCounters + 16'h40 * p, v);
      check(v == enqueued, $sformatf("port %0d RX_FRAMES %0d, frames that left %0d", p, v, enqueued
            ));
      read_counter64(RegPortCounters + 16'h40 * p + 4, bytes);
      check(bytes == enqueued_bytes, $sformatf(
            "port %0d RX_BYTES %0d, expected %0d", p, bytes, enqueued_bytes));
      drop_sum = 0;
      for (int r = 0; r < NUM_DROPS; r++) begin
        // counter order in the map: ERROR RUNT OVERSIZE DEST LOSSY_SOP LOSSY_MID HEADROOM NOBUF
        read_reg(RegPortCounters + 16'h40 * p + 16'h0C + 4 * r, v);
        drops[r] = v;
        drop_sum += v;
      end
      check(v == drops[7], "");
      check(
          enqueued + drop_sum == arrived, $sformatf(
          "port %0d: RX_FRAMES %0d + discards %0d, frames sent %0d", p, enqueued, drop_sum, arrived
          ));
      check(drops[3] == (fate_count.exists(FATE_DROP_DEST) ? fate_count[FATE_DROP_DEST] : 0),
            $sformatf("port %0d DROP_DEST %0d", p, drops[3]));
      buffer_drops = drops[4] + drops[5] + drops[6] + drops[7];
      check(drops[6] == 0, $sformatf("port %0d DROP_HEADROOM %0d", p, drops[6]));
      if (exact_drops) begin
        check(drops[0] == (fate_count.exists(FATE_DROP_ERROR) ? fate_count[FATE_DROP_ERROR] : 0),
              $sformatf("port %0d DROP_ERROR %0d", p, drops[0]));
        check(drops[1] == (fate_count.exists(FATE_DROP_RUNT) ? fate_count[FATE_DROP_RUNT] : 0),
              $sformatf("port %0d DROP_RUNT %0d", p, drops[1]));
        check(drops[2] == (fate_count.exists(FATE_DROP_OVERSIZE
              ) ? fate_count[FATE_DROP_OVERSIZE] : 0), $sformatf(
              "port %0d DROP_OVERSIZE %0d", p, drops[2]));
        check(buffer_drops == 0, $sformatf(
              "port %0d: %0d buffer discards at a load that needs none", p, buffer_drops));
      end
      read_reg(RegPortCounters + 16'h40 * p + 16'h2C, v);
      // The specification can be read as counting every rising bit, every cycle in which a bit
      // rises, or every rise of the port's XOFF as a whole, so any of the three is accepted.
      check(
          v == u_pfc.xoff_rises[p] || v == u_pfc.xoff_rise_cycles[p] ||
                v == u_pfc.xoff_any_rises[p],
          $sformatf(
          "port %0d XOFF_EVENTS %0d, seen %0d bit rises, %0d cycles with a rise, %0d rises of any bit",
          p,
          v,
          u_pfc.xoff_rises[p],
          u_pfc.xoff_rise_cycles[p],
          u_pfc.xoff_any_rises[p]
          ));
    end

    foreach (departed[o]) departed[o] = 0;
    foreach (model.frames[i])
      if (model.frames[i].departures > 0 && model.counted(i)) departed[model.frames[i].out]++;
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      read_reg(RegOutCounters + 16'h20 * o, v);
      check(v == sb.tx_frames[o], $sformatf(
            "%s TX_FRAMES %0d, seen %0d", sb.out_name(o), v, sb.tx_frames[o]));
      read_counter64(RegOutCounters + 16'h20 * o + 4, bytes);
      check(bytes == sb.tx_bytes[o], $sformatf(
            "%s TX_BYTES %0d, seen %0d", sb.out_name(o), bytes, sb.tx_bytes[o]));
      read_reg(RegOutCounters + 16'h20 * o + 16'h0C, v);
      check(v == sb.truncated[o], $sformatf(
            "%s TRUNCATED %0d, seen %0d", sb.out_name(o), v, sb.truncated[o]));
    end
    read_reg(RegDupRow, v);
    check(v == model.dup_rows, $sformatf("DUP_ROW %0d, expected %0d", v, model.dup_rows));

    $display("measure: lossless frames lost %0d", lossless_lost);
    if (check_lossless)
      check(lossless_lost == 0, $sformatf("%0d lossless frames lost", lossless_lost));
    check_cell_logs();
  endtask

  // UPLINK MEASUREMENTS
  // Figures of the last measure_windows, for tests that check more than the targets
  int meas_windows_waiting;
  int meas_start_max;
  int meas_busy_windows;
  int meas_util_min_x10;
  longint meas_tail_max;
  bit check_utilization = 1;  // off where slots are too short for the target by design

  task automatic measure_windows();
    /*verilator no_inline_task*/
    int late_windows;
    int low_util;
    longint max_frame_ns;
    window_t w;
    frame_t f;
    longint backlog_ns;
    longint capacity_ns;
    bit has_frame;
    bit left_behind;
    int util_x10;
    int row_ids[$];

    meas_windows_waiting = 0;
    meas_start_max = 0;
    meas_busy_windows = 0;
    meas_util_min_x10 = 1000;
    meas_tail_max = 0;
    late_windows = 0;
    low_util = 0;
    max_frame_ns = model.frame_wire_ns(MaxFrame);
    foreach (model.windows[i]) begin
      w = model.windows[i];
      capacity_ns = w.deadline_ns - w.open_ns;
      has_frame = 0;
      left_behind = 0;
      backlog_ns = 0;
      if (model.frames_of_row.exists(w.row)) row_ids = model.frames_of_row[w.row];
      else row_ids.delete();
      foreach (row_ids[k]) begin
        f = model.frames[row_ids[k]];
        if (f.departures == 0 || f.out >= NUM_PORTS) continue;
        if (cycle_to_ns(
                f.arrive_last_cycle + EnqueueAllowance
            ) <= w.last_end_ns && f.leave_first_ns > w.deadline_ns)
          left_behind = 1;
        if (f.arrive_last_cycle + EnqueueAllowance > w.open_cycle) continue;
        if (f.leave_first_cycle <= w.open_cycle) continue;
        // a frame longer than the whole window is no load for it
        if (model.frame_wire_ns(f.len) <= capacity_ns) backlog_ns += model.frame_wire_ns(f.len);
        if (w.open_ns + 2 * DrainStartLimit + model.frame_wire_ns(f.len) <= w.deadline_ns - SelectMarginNs)
          has_frame = 1;
      end

      // drain start, with the sink always ready
      if (has_frame && w.down_cycle < 0 && traffic.sink_mode[w.uplink] == 0) begin
        meas_windows_waiting++;
        if (w.first_beat_cycle < 0) late_windows++;
        else if (w.first_beat_cycle - w.open_cycle > meas_start_max)
          meas_start_max = int'(w.first_beat_cycle - w.open_cycle);
        if (w.first_beat_cycle - w.open_cycle > DrainStartLimit) begin
          late_windows++;
          if (late_windows <= 3)
            $display("late window: uplink %0d row %0d opened in cycle %0d, first beat %0d cycles later",
                     w.uplink, w.row, w.open_cycle, w.first_beat_cycle - w.open_cycle);
        end
      end

      // utilization and tail waste where the backlog exceeds the capacity, sinks that keep up
      if (backlog_ns > capacity_ns && w.down_cycle < 0 && capacity_ns > 0 &&
          traffic.sink_mode[w.uplink] < 2) begin
        meas_busy_windows++;
        util_x10 = int'(w.carried_ns * 1000 / capacity_ns);
        if (util_x10 < meas_util_min_x10) meas_util_min_x10 = util_x10;
        if (util_x10 < UtilizationPercent * 10) begin
          low_util++;
          if (low_util <= 5)
            $display(
                "busy window: uplink %0d row %0d open at %0d ns, deadline %0d ns, %0d frames, %0d.%0d%%",
                w.uplink,
                w.row,
                w.open_ns,
                w.deadline_ns,
                w.frames,
                util_x10 / 10,
                util_x10 % 10
            );
        end
        // the tail counts as waste only while frames of the row were left for later
        if (left_behind && w.deadline_ns - w.last_end_ns > meas_tail_max)
          meas_tail_max = w.deadline_ns - w.last_end_ns;
      end
    end
    $display("uplink windows: %0d, %0d with a frame waiting, %0d with backlog over capacity",
             model.windows.size(), meas_windows_waiting, meas_busy_windows);
    $display("drain start max: %0d cycles (target %0d)", meas_start_max, DrainStartLimit);
    if (meas_busy_windows > 0) begin
      $display("uplink utilization min: %0d.%0d%% (target %0d%%)", meas_util_min_x10 / 10,
               meas_util_min_x10 % 10, UtilizationPercent);
      $display("tail waste max: %0d ns (target %0d)", meas_tail_max, max_frame_ns);
    end
    if (check_drain_start)
      check(late_windows == 0, $sformatf(
            "%0d windows start later than %0d cycles after circuit_ready",
            late_windows,
            DrainStartLimit
            ));
    if (check_utilization) begin
      check(low_util == 0, $sformatf(
            "%0d busy windows below %0d%% of line rate", low_util, UtilizationPercent));
      check(meas_tail_max <= max_frame_ns, $sformatf(
            "tail waste %0d ns over one maximum frame (%0d ns)", meas_tail_max, max_frame_ns));
    end
  endtask

  task automatic final_checks();
    /*verilator no_inline_task*/
    logic [31:0] v;
    read_reg(RegFreeCells, v);
    check(v == NUM_CELLS, $sformatf("FREE_CELLS %0d at the end, expected %0d", v, NUM_CELLS));
    check(sb.idle(), "a frame is still in progress at the end");
    check(pfc_xoff == '0, $sformatf("XOFF still asserted at the end: %h", pfc_xoff));
    check_counters();
    sb.check_order();
    measure_windows();
    $display("measure: XOFF latency max %0d cycles over %0d events", u_pfc.worst_latency,
             u_pfc.latency_events);
    u_pfc.report(XoffLatencyLimit);
    if (expect_packet_path) check(sb.tx_frames[NUM_PORTS] > 0, "no frame on the packet path");
  endtask

  // Failures end with a nonzero exit even where the simulator goes on after $error.
  task automatic finish();
    /*verilator no_inline_task*/
    if (checks_passed == 0) check(0, "the test ran no check");
    summary();
    if (checks_failed > 0) $fatal(1, "%0d checks failed", checks_failed);
    $finish;
  endtask

  // TRAFFIC TESTS
  task automatic traffic_test();
    /*verilator no_inline_task*/
    traffic.dest_lo = 0;
    traffic.dest_hi = NUM_DESTS - 1;
    start_default_schedule(slot_ns, 1000);
    wait_ns(1000);
    foreach (traffic.enable[p]) begin
      traffic.enable[p]   = 1;
      traffic.load_pct[p] = traffic_load;
    end
    run_traffic(traffic_ns);
  endtask

  task automatic test_smoke();
    /*verilator no_inline_task*/
    exact_drops = 1;
    traffic.len_min = MinFrame;
    traffic.len_max = 1500;
    traffic.dest_lo = 5;
    traffic.dest_hi = 5;
    start_default_schedule(slot_ns, 1000);
    wait_ns(1000);
    traffic.enable[0]   = 1;
    traffic.load_pct[0] = 20;
    run_traffic(3000);
  endtask

  task automatic configure_errors();
    /*verilator no_inline_task*/
    exact_drops = 1;
    traffic.bad_pct = 30;
    traffic.allow_dest_error = (NUM_DESTS < (1 << DEST_W));
    traffic_load = 30;
    traffic.len_max = 2000;
  endtask

  task automatic configure_backpressure();
    /*verilator no_inline_task*/
    foreach (traffic.sink_mode[o]) traffic.sink_mode[o] = (o % 2) ? 2 : 1;
    traffic.sink_ready_pct = 60;
    u_optical.down_pct = 20;
    u_optical.repeat_ready_pct = 50;
    u_optical.same_cycle_pct = 5;
    check_drain_start = 0;
    traffic_load = 60;
  endtask

  // PFC: a lossless class to a row no circuit serves end_ns XOFF has held a while
  task automatic test_pfc();
    /*verilator no_inline_task*/
    logic [31:0] v;
    longint end_ns;
    int quanta;
    quanta = 16'h1234;
    u_apb.write_ok(RegClassBase + ClassStride * 3 + OffPauseQuanta, quanta);
    model.pause_quanta[3] = quanta;
    u_pfc.measure_latency = 1;
    u_pfc.xoff_threshold = model.xoff_thr[3];
    traffic.xoff_delay_ns = 1000;
    traffic.len_min = MinFrame;
    traffic.len_max = MaxFrame;
    traffic.dest_lo = 5;
    traffic.dest_hi = 5;
    foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 3);
    traffic.enable[0] = 1;
    end_ns = longint'(timebase_ns) + 40000;
    while (pfc_xoff[3] !== 1'b1 && longint'(timebase_ns) < end_ns) @(posedge clk);
    check(pfc_xoff[3] === 1'b1, "XOFF of port 0 class 3 never rose");
    wait_ns(3000);
    check(pfc_quanta[16*3+:16] == quanta, $sformatf(
          "pfc_quanta %h during XOFF", pfc_quanta[16*3+:16]));
    read_reg(RegPortCounters + 16'h0C + 4 * 6, v);
    check(v == 0, $sformatf("DROP_HEADROOM %0d under the MAC contract", v));
    traffic.enable[0] = 0;
    wait_ns(1000);
    start_default_schedule(slot_ns, 1000);
  endtask

  // One VOQ filled before any schedule runs, then drained
  task automatic test_backlog();
    /*verilator no_inline_task*/
    traffic.len_min = MinFrame;
    traffic.len_max = MaxFrame;
    traffic.dest_lo = 5;
    traffic.dest_hi = 5;
    foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 0);
    traffic.enable[0]   = 1;
    traffic.load_pct[0] = 100;
    wait_ns(12000);
    traffic.enable[0] = 0;
    wait_ns(1000);
    exact_drops = 1;
    start_default_schedule(slot_ns, 1000);
  endtask

  // Packet path: destinations no slot serves, with STARVE_NS set for every class.
  task automatic test_starve();
    /*verilator no_inline_task*/
    int entries[NUM_PORTS];
    for (int c = 0; c < NumClasses; c++) begin
      u_apb.write_ok(RegClassBase + ClassStride * c + OffStarve, 2000);
      model.starve_ns[c] = 2000;
    end
    foreach (entries[u]) entries[u] = (u == 0) ? 0 : -1;
    u_optical.program_slot(0, slot_ns, entries);
    u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
    u_optical.commit(CommitSchedule);
    exact_drops = 1;
    check_drain_start = 0;
    traffic.len_min = MinFrame;
    traffic.len_max = 4000;
    traffic.dest_lo = 0;
    traffic.dest_hi = 3;
    traffic.enable[0] = 1;
    traffic.enable[1] = 1;
    traffic.load_pct[0] = 20;
    traffic.load_pct[1] = 20;
    expect_packet_path = 1;
    run_traffic(traffic_ns);
  endtask

  // REGISTER TESTS
  task automatic check_register_map();
    /*verilator no_inline_task*/
    int unsigned addrs[$];
    reg_info_t r;
    logic [31:0] data;
    logic [31:0] pattern;
    bit err;
    int unsigned a;

    for (a = 0; a < 16'h0080; a += 4) addrs.push_back(a);
    for (a = 16'h0100; a < 16'h0400; a += 4) addrs.push_back(a);
    for (a = 16'h0800; a < 16'h0800 + 4 * NUM_DESTS + 8; a += 4) addrs.push_back(a);
    for (a = 16'h0A00; a < 16'h0A00 + 4 * NUM_DESTS + 8; a += 4) addrs.push_back(a);
    for (int s = 0; s < 64; s += (s < 2 || s > 61) ? 1 : 13)
      for (a = 0; a < 16'h80; a += 4) begin
        addrs.push_back(16'h4000 + 16'h80 * s + a);
        addrs.push_back(16'h6000 + 16'h80 * s + a);
      end
    for (a = 16'h1000; a < 16'h1000 + 16'h40 * NUM_PORTS + 16'h40; a += 4) addrs.push_back(a);
    for (a = 16'h1800; a < 16'h1800 + 16'h20 * (NUM_PORTS + 1) + 16'h20; a += 4) addrs.push_back(a);
    for (a = 16'h1C00; a < 16'h1C20; a += 4) addrs.push_back(a);
    addrs.push_back(16'h0C00);
    addrs.push_back(16'h2000);
    addrs.push_back(16'h3FFC);
    addrs.push_back(16'h8000);
    addrs.push_back(16'hFFFC);

    // reset values, and reads of unmapped addresses
    foreach (addrs[i]) begin
      r = model.reg_info(addrs[i]);
      u_apb.read(16'(addrs[i]), data, err);
      if (r.access == ACC_NONE)
        check(err && data == 0, $sformatf(
              "unmapped %h reads %h with PSLVERR %0d", addrs[i], data, err));
      else
        check(!err && data == (r.reset & r.mask), $sformatf(
              "%s (%h) resets to %h with PSLVERR %0d, expected %h",
              r.name,
              addrs[i],
              data,
              err,
              r.reset & r.mask
              ));
    end

    // access types
    foreach (addrs[i]) begin
      a = addrs[i];
      r = model.reg_info(a);
      pattern = 32'h5A3C_96E1 ^ (a * 32'h0101_0101);
      case (r.access)
        ACC_NONE: expect_write(16'(a), pattern, 1, "unmapped");
        ACC_RO: begin
          expect_write(16'(a), pattern, 1, r.name);
          expect_reg(16'(a), r.reset, r.mask, {r.name, " after a refused write"});
        end
        ACC_RW, ACC_SH: begin
          if (a == RegErrEnable) continue;
          expect_write(16'(a), pattern, 0, r.name);
          expect_reg(16'(a), pattern & r.mask, 32'hFFFF_FFFF, {r.name, " read back"});
          expect_write(16'(a), r.reset, 0, r.name);
        end
        default:  ;
      endcase
    end
  endtask

  task automatic test_regs();
    /*verilator no_inline_task*/
    logic [31:0] v;
    bit err;

    // shadows were written back, the active copies never moved
    expect_reg(RegCommit, 0, 32'h7, "COMMIT pending bits without a commit");

    // byte lanes
    u_apb.write_strb(RegTimePerByte, 32'h00CD_AB00, 4'b0010, err);
    check(!err, "write with PSTRB 0010 refused");
    expect_reg(RegTimePerByte, 32'h0000_AB7B, 32'hFF_FFFF, "TIME_PER_BYTE after a lane-1 write");
    u_apb.write_strb(RegTimePerByte, 32'hFFFF_FFFF, 4'b0000, err);
    expect_reg(RegTimePerByte, 32'h0000_AB7B, 32'hFF_FFFF, "TIME_PER_BYTE after PSTRB 0000");
    u_apb.write_strb(RegTimePerByte, 32'h0012_0000, 4'b0100, err);
    expect_reg(RegTimePerByte, 32'h0012_AB7B, 32'hFF_FFFF, "TIME_PER_BYTE after a lane-2 write");
    u_apb.write_ok(RegTimePerByte, 5243);

    // ERR_STATUS.APB, irq and write one to clear
    u_apb.write_ok(RegErrStatus, 32'hF);
    expect_reg(RegErrStatus, 0, 32'hF, "ERR_STATUS after clearing");
    u_apb.write_ok(RegErrEnable, ErrApb);
    @(posedge clk);
    check(irq === 1'b0, "irq with ERR_STATUS clear");
    u_apb.read(16'h2000, v, err);
    check(err, "unmapped read without PSLVERR");
    expect_reg(RegErrStatus, ErrApb, 32'hF, "ERR_STATUS.APB after PSLVERR");
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq low with ERR_STATUS.APB enabled");
    u_apb.write_ok(RegErrEnable, 0);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq high with every enable clear");
    u_apb.write_ok(RegErrStatus, ErrApb);
    expect_reg(RegErrStatus, 0, 32'hF, "ERR_STATUS.APB after write one to clear");
    expect_write(RegId, 0, 1, "ID");
    expect_reg(RegErrStatus, ErrApb, 32'hF, "ERR_STATUS.APB after a read-only write");

    // CTRL reads zero
    u_apb.write_ok(RegCtrl, 1);
    expect_reg(RegCtrl, 0, 32'h1, "CTRL.COUNTER_CLEAR reads zero");
    expect_reg(RegFreeCells, NUM_CELLS, 32'hFFFF_FFFF, "FREE_CELLS at rest");
  endtask

  // COMMITS
  // The next slot boundary of the controller's copy, then offset_ns into that slot
  task automatic wait_for_slot_time(input longint offset_ns);
    /*verilator no_inline_task*/
    longint target;
    if (!u_optical.running) begin
      while (!u_optical.running) @(posedge clk);
      target = u_optical.slot_start;
    end else begin
      target = u_optical.slot_end;
    end
    while (longint'(timebase_ns) < target + offset_ns) @(posedge clk);
  endtask

  task automatic test_commit();
    /*verilator no_inline_task*/
    logic [31:0] v;
    bit err;
    int entries[NUM_PORTS];
    longint boundary;
    int thr_addr;

    // remap commit with no schedule applies at once
    u_optical.program_remap(1, 2);
    u_optical.program_remap(2, 1);
    expect_reg(RegRemapAct + 4, 1, 32'hFFFF, "REMAP_ACT[1] before the commit");
    u_optical.commit(CommitRemap);
    repeat (4) @(posedge clk);
    expect_reg(RegRemapAct + 4, 2, 32'hFFFF, "REMAP_ACT[1] after the commit");
    expect_reg(RegCommit, 0, 32'h7, "COMMIT pending after an immediate remap commit");

    // threshold commit refused when the reservations leave too little shared pool
    thr_addr = RegThrBase + ClassStride * 3 + OffAlphaHeadroom;
    u_apb.write_ok(RegErrStatus, 32'hF);
    u_apb.write_ok(16'(thr_addr), (32'h7FFF << 16) | 4);
    expect_write(RegCommit, CommitThresholds, 1, "refused threshold commit");
    expect_reg(RegErrStatus, ErrThrRefused | ErrApb, ErrThrRefused | ErrApb,
               "ERR_STATUS after a refused threshold commit");
    expect_reg(RegCommit, 0, 32'h7, "COMMIT pending after a refused threshold commit");
    expect_reg(RegThrActBase + ClassStride * 3 + OffAlphaHeadroom,
               (model.headroom[3] << 16) | 4, 32'hFFFF_000F,
               "active HEADROOM after a refused commit");
    u_apb.write_ok(16'(thr_addr), (model.headroom[3] << 16) | 4);
    u_apb.write_ok(RegThrBase + ClassStride * 3 + OffXoffThr, NUM_CELLS / 40);
    u_apb.write_ok(RegCommit, CommitThresholds);
    model.commits++;
    repeat (4) @(posedge clk);
    expect_reg(RegThrActBase + ClassStride * 3 + OffXoffThr, NUM_CELLS / 40, 32'hFFFF,
               "active XOFF_THR after the commit");

    // a running schedule of two slots, the second with a duplicate row
    foreach (entries[u]) entries[u] = -1;
    entries[0] = 0;
    u_optical.program_slot(0, 4000, entries);
    entries[0] = 3;
    entries[1] = 3;
    u_optical.program_slot(1, 4000, entries);
    u_optical.program_schedule(2, longint'(timebase_ns) + 2000, 100);
    u_optical.commit(CommitSchedule);
    expect_reg(RegStatus, 0, 32'h1, "STATUS.RUNNING before the epoch");
    wait_for_slot_time(0);
    wait_ns(200);
    expect_reg(RegStatus, 1, 32'h3F01, "STATUS in slot 0");
    expect_reg(RegNumSlotsAct, 2, 32'h7F, "NUM_SLOTS_ACT");
    wait_for_slot_time(200);
    expect_reg(RegStatus, 32'h101, 32'h3F01, "STATUS in slot 1");
    expect_reg(RegErrStatus, ErrDupRow, ErrDupRow, "ERR_STATUS.DUP_ROW");

    // schedule commit while running: pending end_ns the first boundary PRESELECT_NS away
    wait_for_slot_time(100);
    u_apb.write_ok(RegSlot, 5000);
    u_optical.shadow_duration[0] = 5000;
    u_optical.commit(CommitSchedule);
    expect_reg(RegCommit, CommitSchedule, 32'h7, "COMMIT pending while running");
    u_apb.write(RegSlot, 6000, err);
    check(err, "shadow write while its commit is pending was accepted");
    expect_reg(RegSlot, 5000, 32'hFFFF_FFFF, "DURATION_NS[0] after a refused write");
    expect_write(RegEpochLo, 32'h1234, 1, "EPOCH_LO while the schedule commit is pending");
    expect_write(RegRemap + 8, 2, 0, "remap shadow while only the schedule commit is pending");
    u_optical.shadow_remap[2] = 2;
    expect_reg(RegSlotAct, 4000, 32'hFFFF_FFFF, "DURATION_NS_ACT[0] before the boundary");
    boundary = u_optical.slot_end;
    wait_for_slot_time(200);
    expect_reg(RegCommit, 0, 32'h7, "COMMIT pending after the boundary");
    expect_reg(RegSlotAct, 5000, 32'hFFFF_FFFF, "DURATION_NS_ACT[0] after the boundary");
    expect_reg(RegEpochLoAct, boundary[31:0], 32'hFFFF_FFFF, "EPOCH_LO_ACT reads the boundary");
    expect_reg(RegStatus, 1, 32'h3F01, "STATUS at slot 0 of the new table");

    // PRESELECT_NS: a commit too close to the boundary waits for the one after
    u_optical.program_preselect(3000);
    wait_for_slot_time(2500);
    u_optical.commit(CommitRemap);
    expect_reg(RegCommit, CommitRemap, 32'h7, "remap commit pending");
    wait_for_slot_time(200);
    expect_reg(RegCommit, CommitRemap, 32'h7, "remap commit still pending after a near boundary");
    wait_for_slot_time(200);
    expect_reg(RegCommit, 0, 32'h7, "remap commit applied at the following boundary");
    expect_reg(RegRemapAct + 8, 2, 32'hFFFF, "REMAP_ACT[2] after the delayed commit");

    // stopping
    wait_for_slot_time(100);
    stop_schedule();
    wait_for_slot_time(200);
    expect_reg(RegStatus, 0, 32'h1, "STATUS.RUNNING after a commit of zero slots");

    // a past epoch starts the schedule no later than 128 ns after the commit
    u_optical.program_schedule(2, 0, 100);
    u_optical.commit(CommitSchedule);
    wait_ns(300);
    expect_reg(RegStatus, 1, 32'h1, "STATUS.RUNNING after a commit with a past epoch");
    wait_for_slot_time(100);
    stop_schedule();
    wait_for_slot_time(200);
    expect_reg(RegStatus, 0, 32'h1, "STATUS.RUNNING after the second stop");

    // remap and schedule in one write with none running: two loads, two counts
    u_optical.program_remap(3, 5);
    u_optical.program_schedule(2, longint'(timebase_ns) + 2000, 100);
    u_optical.commit(CommitSchedule | CommitRemap);
    repeat (4) @(posedge clk);
    expect_reg(RegRemapAct + 12, 5, 32'hFFFF, "REMAP_ACT[3] loaded at once with the schedule pending");
    read_reg(RegCommits, v);
    check(v == model.commits, $sformatf("COMMITS %0d before slot 0, expected %0d", v, model.commits));
    wait_for_slot_time(100);
    read_reg(RegCommits, v);
    check(v == model.commits, $sformatf("COMMITS %0d after slot 0 began, expected %0d", v,
          model.commits));
    stop_schedule();
    wait_for_slot_time(200);
    read_reg(RegCommits, v);
    check(v == model.commits, $sformatf("COMMITS %0d, expected %0d", v, model.commits));
    read_reg(RegDupRow, v);
    check(v == model.dup_rows, $sformatf("DUP_ROW %0d, expected %0d", v, model.dup_rows));
  endtask

  // RESET IN TRAFFIC
  task automatic test_reset();
    /*verilator no_inline_task*/
    logic [31:0] v;
    bit err;
    traffic.len_min = MinFrame;
    traffic.len_max = MaxFrame;
    traffic.dest_lo = 0;
    traffic.dest_hi = NUM_DESTS - 1;
    start_default_schedule(slot_ns, 1000);
    wait_ns(1000);
    foreach (traffic.enable[p]) traffic.enable[p] = 1;
    wait_ns(6000 + (seed % 7) * 311);

    // reset in the middle of frames; the first access completes in the first cycle after it
    foreach (traffic.enable[p]) traffic.enable[p] = 0;
    apply_reset(3);
    fork
      begin
        u_apb.read(RegId, v, err);
        check(!err && v == 32'h48544D31, $sformatf("ID %h in the first access after reset", v));
      end
      begin
        @(posedge clk);
        @(posedge clk);
        @(negedge clk);
        check(s_axis_tready == '1, $sformatf(
              "s_axis_tready %b in the first cycle after reset", s_axis_tready));
      end
    join
    read_reg(RegFreeCells, v);
    check(v == NUM_CELLS, $sformatf("FREE_CELLS %0d right after reset", v));
    expect_reg(RegNumSlotsAct, 0, 32'h7F, "NUM_SLOTS_ACT after reset");
    expect_reg(RegStatus, 0, 32'h3F01, "STATUS after reset");
    expect_reg(RegPortCounters, 0, 32'hFFFF_FFFF, "RX_FRAMES of port 0 after reset");

    // traffic again
    start_default_schedule(slot_ns, 1000);
    foreach (traffic.enable[p]) traffic.enable[p] = 1;
    run_traffic(traffic_ns);
  endtask

  // TEST GROUPS
  `include "htm_tb_tests_adm.svh"
  `include "htm_tb_tests_sched.svh"
  `include "htm_tb_tests_csr.svh"
  `include "htm_tb_tests_rate.svh"
  `include "htm_tb_tests_discard.svh"
  `include "htm_tb_tests_stress.svh"
  `include "htm_tb_tests_ingress.svh"
  `include "htm_tb_tests_line.svh"

  task automatic run_group(input int group, input string name, output bit found);
    /*verilator no_inline_task*/
    case (group)
      0: tests_adm(name, found);
      1: tests_sched(name, found);
      2: tests_csr(name, found);
      3: tests_discard(name, found);
      5: tests_stress(name, found);
      6: tests_ingress(name, found);
      7: tests_line(name, found);
      default: tests_rate(name, found);
    endcase
  endtask

  // WATCHDOG
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    while (cycle < max_cycles) @(posedge clk);
    check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
    summary();
    $fatal(1, "watchdog");
  end

  // TEST SELECTION
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("traffic_ns=%d", traffic_ns)) traffic_ns = 15000;
    if (!$value$plusargs("drain_ns=%d", drain_limit_ns)) drain_limit_ns = 60000;
    if (!$value$plusargs("slot_ns=%d", slot_ns)) slot_ns = 3000;
    exact_drops = 0;
    check_lossless = 1;
    check_drain_start = 1;
    model = new(NUM_PORTS, NUM_DESTS, NUM_CELLS, NUM_BANKS);
    sb = new(model);
    traffic = new(NUM_PORTS);
    traffic.seed = seed;
    // sinks ready from the first reset on, before any test sequence runs
    traffic.sink_ready_in_reset = $test$plusargs("sink_ready_in_reset");
    // smaller builds reserve less headroom: one maximum frame, a margin, then 0.294 cells a ns
    if ((model.headroom[3] - 160) * 1000 / 294 < traffic.xoff_delay_ns)
      traffic.xoff_delay_ns = (model.headroom[3] > 160) ? (model.headroom[3] - 160) * 1000 / 294 : 0;
    $display("test %s seed %0d: %0d ports, %0d destinations, %0d cells", test_name, seed,
             NUM_PORTS, NUM_DESTS, NUM_CELLS);

    // rst_n falls before the first edge, so every asynchronous reset acts on any start value
    rst_n = 1'b1;
    #(HalfPeriodNs / 2);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (test_name == "random_init") begin
      // one short reset from whatever state the storage starts in
      rst_n = 1'b1;
      @(negedge clk);
      apply_reset(1);
    end else begin
      rst_n = 1'b1;
    end
    model.reset();
    wait_reset_exit();
    repeat (4) @(posedge clk);

    traffic_load = 100;
    ends_with_drain = 1;
    case (test_name)
      "mix64": traffic.len_max = MinFrame;
      "mix65": begin
        traffic.len_min = MinFrame + 1;
        traffic.len_max = MinFrame + 1;
      end
      "backpressure": configure_backpressure();
      "errors": configure_errors();
      "regs", "commit": ends_with_drain = 0;
      default: ;
    endcase
    if (test_name == "regs" || test_name == "random_init") check_register_map();

    case (test_name)
      "smoke", "random_init": test_smoke();
      "uniform", "mix64", "mix65", "backpressure", "errors": traffic_test();
      "regs": test_regs();
      "commit": test_commit();
      "reset": test_reset();
      "pfc": test_pfc();
      "backlog": test_backlog();
      "starve": test_starve();
      default: begin
        found = 1'b0;
        for (int group = 0; group < 8 && !found; group++) run_group(group, test_name, found);
        if (!found) begin
          check(0, $sformatf("unknown test %s", test_name));
          ends_with_drain = 0;
        end
      end
    endcase

    if (ends_with_drain) begin
      drain(drain_limit_ns);
      final_checks();
    end
    finish();
  end

endmodule
