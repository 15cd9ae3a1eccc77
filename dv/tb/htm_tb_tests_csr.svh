// REGISTER, COUNTER AND RESET TESTS

localparam int CsrQuietBefore = 48;  // cycles without a last beat before a COUNTER_CLEAR
localparam int CsrQuietAfter = 30;  // and after it
localparam int CsrPorts = 4;  // ports that send in the clear test

// Last beat of a port's frame in progress, or -1 when the port is between frames
function automatic longint csr_frame_end(int port, output longint previous_end);
  longint end_cycle;
  end_cycle = -1;
  previous_end = -1;
  for (int i = model.frames.size() - 1; i >= 0; i--) begin
    if (model.frames[i].port != port) continue;
    if (model.frames[i].fate == FATE_PENDING) begin
      if (model.frames[i].arrive_first_cycle < 0) return -1;
      end_cycle = model.frames[i].arrive_first_cycle + (model.frames[i].len + 31) / 32 - 1;
    end else begin
      previous_end = model.frames[i].arrive_last_cycle;
      return end_cycle;
    end
  end
  return end_cycle;
endfunction

// A cycle in which no output carries a frame, no uplink is open and every sending port is in
// the middle of a long frame, so a clear now splits the counts exactly
function automatic bit csr_quiet(int ports);
  longint end_cycle;
  longint previous_end;
  if (!sb.idle()) return 0;
  foreach (model.open_window[u]) if (model.open_window[u] >= 0) return 0;
  for (int p = 0; p < ports; p++) begin
    end_cycle = csr_frame_end(p, previous_end);
    if (end_cycle < longint'(cycle) + CsrQuietAfter) return 0;
    if (previous_end > longint'(cycle) - CsrQuietBefore) return 0;
  end
  return 1;
endfunction

// Every last beat of the sending ports stays clear of the cycle of the clear
function automatic int csr_ends_near(longint clear_cycle);
  int near;
  near = 0;
  foreach (model.frames[i])
  if (model.frames[i].arrive_last_cycle > clear_cycle - CsrQuietBefore + 4 &&
      model.frames[i].arrive_last_cycle < clear_cycle + CsrQuietAfter - 8)
    near++;
  return near;
endfunction

// COUNTER_CLEAR DURING TRAFFIC
// Counters after a first run against the model, then a clear in mid-traffic at a cycle the
// testbench picks, and every counter from that cycle on against the model.
task automatic test_csr_counter_clear();
  /*verilator no_inline_task*/
  logic [31:0] v;
  longint clear_cycle;
  longint limit_ns;
  bit found_quiet;
  exact_drops = 1;
  traffic.bad_pct = 20;
  traffic.allow_dest_error = 0;  // a destination discard is counted at the first beat
  traffic.len_min = 1500;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  start_default_schedule(slot_ns, 1000);
  wait_ns(1000);

  // first run, from the power-up reset
  for (int p = 0; p < CsrPorts; p++) traffic.enable[p] = 1;
  run_traffic(4000);
  drain(drain_limit_ns);
  check_counters();

  // second run with the clear in its middle
  for (int p = 0; p < CsrPorts; p++) traffic.enable[p] = 1;
  wait_ns(5000);
  limit_ns = longint'(timebase_ns) + 40000;
  found_quiet = 0;
  while (!found_quiet && longint'(timebase_ns) < limit_ns) begin
    @(posedge clk);
    found_quiet = csr_quiet(CsrPorts);
  end
  check(found_quiet, "no quiet cycle for COUNTER_CLEAR in 40 us");
  u_apb.write_ok(RegCtrl, 1);
  clear_cycle = longint'(cycle);
  model.count_start_cycle = clear_cycle;
  model.commits = 0;
  model.dup_rows = 0;
  sb.clear_counts();
  u_pfc.clear_counts();
  $display("COUNTER_CLEAR in cycle %0d", clear_cycle);

  // straight after the clear
  expect_reg(RegPortCounters, 0, 32'hFFFF_FFFF, "RX_FRAMES of port 0 after the clear");
  expect_reg(RegPortCounters + 4, 0, 32'hFFFF_FFFF, "RX_BYTES_LO of port 0 after the clear");
  expect_reg(RegPortCounters + 8, 0, 32'hFFFF_FFFF, "RX_BYTES_HI of port 0 after the clear");
  expect_reg(RegOutCounters, 0, 32'hFFFF_FFFF, "TX_FRAMES of uplink 0 after the clear");
  expect_reg(RegCommits, 0, 32'hFFFF_FFFF, "COMMITS after the clear");

  wait_ns(6000);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  check(csr_ends_near(clear_cycle) == 0, $sformatf(
        "%0d frames end near the clear in cycle %0d", csr_ends_near(clear_cycle), clear_cycle));
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();

  // every byte counter reads zero in its high word, read low then high
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_reg(16'(RegPortCounters + 16'h40 * p + 4), v);
    read_reg(16'(RegPortCounters + 16'h40 * p + 8), v);
    check(v == 0, $sformatf("port %0d RX_BYTES_HI %0d after the clear", p, v));
  end
  for (int o = 0; o < NUM_OUTPUTS; o++) begin
    read_reg(16'(RegOutCounters + 16'h20 * o + 4), v);
    read_reg(16'(RegOutCounters + 16'h20 * o + 8), v);
    check(v == 0, $sformatf("%s TX_BYTES_HI %0d after the clear", sb.out_name(o), v));
  end
  expect_reg(RegCommits, 0, 32'hFFFF_FFFF, "COMMITS at the end");
endtask

// RESET IN MID-TRAFFIC
// The ports keep sending through the reset. In the first cycle after the reset period a
// counter read completes and the ports take beats. Thresholds, tables and counters are back
// at their reset values, and traffic then runs to a drain as after power-up.
task automatic test_csr_reset_traffic();
  /*verilator no_inline_task*/
  logic [31:0] v;
  bit err;
  bit tready_ok;
  logic [15:0] class3;
  class3 = 16'(RegThrBase + ClassStride * 3);

  // thresholds away from their reset values, a schedule, traffic of every class
  u_apb.write_ok(class3 + 16'(OffXoffThr), NUM_CELLS / 64);
  u_apb.write_ok(class3 + 16'(OffXonThr), NUM_CELLS / 128);
  u_apb.write_ok(RegCommit, CommitThresholds);
  u_apb.write_ok(16'(RegClassBase + ClassStride * 3 + OffPauseQuanta), 16'h0777);
  model.pause_quanta[3] = 16'h0777;
  repeat (4) @(posedge clk);
  expect_reg(16'(RegThrActBase + ClassStride * 3 + OffXoffThr), NUM_CELLS / 64, 32'hFFFF,
             "XOFF_THR_ACT before the reset");
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  start_default_schedule(slot_ns, 1000);
  wait_ns(1000);
  foreach (traffic.enable[p]) traffic.enable[p] = 1;
  wait_ns(6000 + (seed % 5) * 537);

  apply_reset(2 + seed % 3);
  fork
    begin
      u_apb.read(RegPortCounters, v, err);
      check(!err && v == 0, $sformatf(
            "RX_FRAMES %0d (error %0d) in the first access after reset", v, err));
    end
    begin
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      tready_ok = (s_axis_tready == '1);
      check(tready_ok, $sformatf("s_axis_tready %b in the first cycle after reset", s_axis_tready));
      check(pfc_xoff == '0, $sformatf("pfc_xoff %h in the first cycle after reset", pfc_xoff));
      check(s_axis_tvalid != '0, "no port presents a beat in the first cycle after reset");
    end
  join

  // state after the reset
  read_reg(RegFreeCells, v);
  check(v == NUM_CELLS, $sformatf("FREE_CELLS %0d right after reset", v));
  expect_reg(RegCommit, 0, 32'h7, "COMMIT after reset");
  expect_reg(RegErrStatus, 0, 32'hF, "ERR_STATUS after reset");
  expect_reg(RegNumSlotsAct, 0, 32'h7F, "NUM_SLOTS_ACT after reset");
  expect_reg(RegStatus, 0, 32'h3F01, "STATUS after reset");
  expect_reg(16'(RegThrActBase + ClassStride * 3 + OffXoffThr), model.xoff_thr[3], 32'hFFFF,
             "XOFF_THR_ACT after reset");
  expect_reg(16'(RegThrBase + ClassStride * 3 + OffXoffThr), model.xoff_thr[3], 32'hFFFF,
             "XOFF_THR shadow after reset");
  expect_reg(16'(RegClassBase + ClassStride * 3 + OffPauseQuanta), model.pause_quanta[3], 32'hFFFF,
             "PAUSE_QUANTA after reset");
  // discard counters stay zero while the ports refill the buffer
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 3; r < 11; r++)
      expect_reg(16'(RegPortCounters + 16'h40 * p + 4 * r), 0, 32'hFFFF_FFFF, $sformatf(
                 "port %0d discard counter at %0h after reset", p, 4 * r));

  // the same traffic again from the reset state
  start_default_schedule(slot_ns, 1000);
  run_traffic(traffic_ns);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
endtask

// ACCESSES BACK TO BACK AFTER A WRITE
// Port 0 sends errored frames and port 1 good ones to row 5, which uplink 0 serves in every
// slot. Each counter is read once it holds a count, then CTRL.COUNTER_CLEAR is written and the
// counter read with its setup phase in the cycle after that write. A W1C, two RW registers,
// a shadow and CTRL are then written and read back the same way.
localparam int CsrRow = 5;

function automatic int csr_frames_of(int port);
  int n;
  n = 0;
  foreach (model.frames[i]) if (model.frames[i].port == port) n++;
  return n;
endfunction

task automatic csr_send(input int errored, input int good);
  /*verilator no_inline_task*/
  int target[2];
  target[0] = csr_frames_of(0) + errored;
  target[1] = csr_frames_of(1) + good;
  for (int p = 0; p < 2; p++) traffic.enable[p] = (csr_frames_of(p) < target[p]);
  while (traffic.enable[0] || traffic.enable[1]) begin
    @(posedge clk);
    for (int p = 0; p < 2; p++) if (csr_frames_of(p) >= target[p]) traffic.enable[p] = 0;
  end
  wait_ns(1000);
  drain(drain_limit_ns);
endtask

// Counts from the model and scoreboard since the last clear
function automatic longint csr_expected(input string name);
  longint n;
  n = 0;
  foreach (model.frames[i]) begin
    if (!model.counted(i)) continue;
    case (name)
      "DROP_ERROR": if (model.frames[i].port == 0 && model.frames[i].fate == FATE_DROP_ERROR) n++;
      "RX_FRAMES": if (model.frames[i].port == 1 && model.frames[i].departures > 0) n++;
      "RX_BYTES_LO":
      if (model.frames[i].port == 1 && model.frames[i].departures > 0) n += model.frames[i].len;
      default: ;
    endcase
  end
  case (name)
    "TX_FRAMES": n = sb.tx_frames[0];
    "TX_BYTES_LO": n = sb.tx_bytes[0];
    "COMMITS": n = model.commits;
    default: ;
  endcase
  return n;
endfunction

task automatic csr_clear_then_read(input string name, input logic [15:0] addr);
  /*verilator no_inline_task*/
  logic [31:0] v;
  logic [31:0] expected;
  bit write_err;
  bit read_err;
  expected = 32'(csr_expected(name));
  check(expected != 0, $sformatf("%s holds no count before the clear", name));
  expect_reg(addr, expected, 32'hFFFF_FFFF, {name, " before the clear"});

  u_apb.write_then_read(RegCtrl, 1, addr, v, write_err, read_err);
  check(u_apb.setup_cycles[1] == u_apb.done_cycles[0] + 1, $sformatf(
        "read of %s set up in cycle %0d, the clear completed in cycle %0d", name,
        u_apb.setup_cycles[1], u_apb.done_cycles[0]));
  model.count_start_cycle = u_apb.done_cycles[0];
  model.commits = 0;
  model.dup_rows = 0;
  sb.clear_counts();
  u_pfc.clear_counts();
  $display("%s: %0d before COUNTER_CLEAR (access phase cycle %0d), %0d in the read set up in cycle %0d",
           name, expected, u_apb.done_cycles[0], v, u_apb.setup_cycles[1]);
  check(!write_err && !read_err && v == 0, $sformatf(
        "%s reads %0d (PSLVERR %0d %0d) in the access after COUNTER_CLEAR, expected 0", name, v,
        write_err, read_err));
  expect_reg(addr, 0, 32'hFFFF_FFFF, {name, " after the clear"});
endtask

task automatic csr_write_then_read(input logic [15:0] addr, input logic [31:0] data,
                                   input logic [31:0] expected, input logic [31:0] mask,
                                   input string name);
  /*verilator no_inline_task*/
  logic [31:0] v;
  bit write_err;
  bit read_err;
  u_apb.write_then_read(addr, data, addr, v, write_err, read_err);
  check(u_apb.setup_cycles[1] == u_apb.done_cycles[0] + 1, $sformatf(
        "read of %s set up in cycle %0d, the write completed in cycle %0d", name,
        u_apb.setup_cycles[1], u_apb.done_cycles[0]));
  check(!write_err && !read_err && (v & mask) == (expected & mask), $sformatf(
        "%s reads %h (PSLVERR %0d %0d) in the access after a write of %h, expected %h", name, v,
        write_err, read_err, data, expected & mask));
endtask

task automatic test_csr_clear_read();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  logic [31:0] v;
  bit err;
  exact_drops = 1;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = CsrRow;
  traffic.dest_hi = CsrRow;
  traffic.bad_kind = 0;
  traffic.port_bad_pct[0] = 100;
  traffic.port_bad_pct[1] = 0;
  traffic.load_pct[0] = 20;
  traffic.load_pct[1] = 20;
  foreach (entries[u]) entries[u] = -1;
  entries[0] = CsrRow;
  u_optical.program_slot(0, slot_ns, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);
  wait_ns(1500);

  // counters
  csr_send(3, 0);
  csr_clear_then_read("DROP_ERROR", RegPortCounters + 16'h0C);
  csr_send(3, 3);
  csr_clear_then_read("RX_FRAMES", RegPortCounters + 16'h40);
  csr_send(0, 3);
  csr_clear_then_read("RX_BYTES_LO", RegPortCounters + 16'h44);
  csr_send(0, 3);
  csr_clear_then_read("TX_FRAMES", RegOutCounters);
  csr_send(0, 3);
  csr_clear_then_read("TX_BYTES_LO", RegOutCounters + 16'h04);
  u_optical.program_remap(CsrRow + 1, CsrRow + 2);
  u_optical.program_remap(CsrRow + 2, CsrRow + 1);
  u_optical.commit(CommitRemap);
  while (u_optical.remap_pending) @(posedge clk);
  wait_ns(100);
  csr_clear_then_read("COMMITS", RegCommits);

  // other access types
  u_apb.read(16'h2000, v, err);
  check(err, "unmapped read without PSLVERR");
  expect_reg(RegErrStatus, ErrApb, ErrApb, "ERR_STATUS.APB after PSLVERR");
  csr_write_then_read(RegErrStatus, ErrApb, 0, ErrApb, "ERR_STATUS.APB (W1C)");
  csr_write_then_read(RegTimePerByte, 5000, 5000, 32'hFF_FFFF, "TIME_PER_BYTE");
  u_apb.write_ok(RegTimePerByte, 5243);
  csr_write_then_read(16'(RegClassBase + ClassStride * 5 + OffPauseQuanta), 16'h1357, 16'h1357,
                      32'hFFFF, "PAUSE_QUANTA of class 5");
  u_apb.write_ok(16'(RegClassBase + ClassStride * 5 + OffPauseQuanta), 16'hFFFF);
  csr_write_then_read(RegRemap + 16'(4 * 9), 3, 3, 32'(NUM_DESTS - 1), "remap shadow 9");
  u_apb.write_ok(RegRemap + 16'(4 * 9), u_optical.shadow_remap[9]);
  csr_write_then_read(RegCtrl, 1, 0, 32'h1, "CTRL");

  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
endtask

// SINKS READY THROUGH RESET
// Every uplink and packet-path sink holds tready high from the first reset on, reset periods
// included, which AXI4-Stream allows. The sequence is that of the reset test, with a reset in
// the middle of frames, and the cycles of reset periods with every sink ready are counted.
int csr_ready_reset_cycles;

always @(negedge clk)
  if (!run_q2 && m_axis_tready == '1 && pkt_axis_tready === 1'b1) csr_ready_reset_cycles++;

task automatic test_reset_ready_sinks();
  /*verilator no_inline_task*/
  int at_start;
  check(traffic.sink_ready_in_reset, "the sinks were not ready through the power-up reset");
  at_start = csr_ready_reset_cycles;
  $display("cycles of the power-up reset with every sink ready: %0d", at_start);
  check(at_start >= 4, $sformatf("every sink ready in %0d cycles of the power-up reset", at_start));
  foreach (traffic.sink_mode[o]) traffic.sink_mode[o] = 0;
  test_reset();
  $display("cycles of the reset in traffic with every sink ready: %0d",
           csr_ready_reset_cycles - at_start);
  check(csr_ready_reset_cycles - at_start >= 3, $sformatf(
        "every sink ready in %0d cycles of the reset in traffic", csr_ready_reset_cycles - at_start));
endtask

task automatic tests_csr(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "csr_counter_clear": test_csr_counter_clear();
    "csr_reset_traffic": test_csr_reset_traffic();
    "csr_clear_read": test_csr_clear_read();
    "reset_ready_sinks": test_reset_ready_sinks();
    default: found = 1'b0;
  endcase
endtask
