// SCHEDULE AND DRAIN TESTS
localparam logic [15:0] RegHandback = 16'h003C;
localparam int OffRewound = 16'h10;
localparam int MaxSchedDests = 128;

int sched_expected_starved = -1;  // exact STARVED where the test can tell, else bounds only

// BUS-RATE WRITES ACROSS EVERY BOUNDARY
localparam int SchedBurstLeadNs = 300;
localparam int SchedBurstTailNs = 200;
localparam int SchedBusLoad = 1000;  // pacing credit never runs out, so frames go back to back
localparam int SchedBurstCheckBefore = 8;  // cycles before the boundary cycle that must be busy
bit sched_bus_bursts;  // variants whose ports write at bus rate around every boundary
bit sched_bursting;
int sched_burst_boundaries;  // boundaries with every port busy from before the boundary cycle
int sched_burst_gaps;  // boundaries where a port paused inside that stretch

// TABLE HELPERS
// One slot giving uplink u the schedule destination dests[u], none where it is negative
task automatic sched_slot(input int s, input int duration_ns, input int dests[NUM_PORTS]);
  /*verilator no_inline_task*/
  u_optical.program_slot(s, duration_ns, dests);
endtask

function automatic void sched_no_entries(output int dests[NUM_PORTS]);
  foreach (dests[u]) dests[u] = -1;
endfunction

task automatic sched_start(input int slots, input longint lead_ns, input longint guard_ns);
  /*verilator no_inline_task*/
  u_optical.program_schedule(slots, longint'(timebase_ns) + lead_ns, guard_ns);
  u_optical.commit(CommitSchedule);
endtask

task automatic sched_wait_applied();
  /*verilator no_inline_task*/
  while (u_optical.schedule_pending || u_optical.remap_pending || u_optical.start_pending)
    @(posedge clk);
endtask

task automatic sched_traffic(input int first_port, input int last_port, input int load_pct);
  /*verilator no_inline_task*/
  for (int p = first_port; p <= last_port; p++) begin
    traffic.load_pct[p] = load_pct;
    traffic.enable[p]   = 1;
  end
endtask

task automatic sched_stop_traffic();
  /*verilator no_inline_task*/
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
endtask

// PREDICTIONS OF STARVED
// Served boundaries of a row in (after_ns, until_ns]
function automatic int sched_boundaries_between(input int row, input longint after_ns,
                                                input longint until_ns);
  int n;
  n = 0;
  foreach (model.served[i])
  if (model.served[i].row == row && model.served[i].boundary_ns > after_ns &&
      model.served[i].boundary_ns <= until_ns)
    n++;
  return n;
endfunction

// Whether an uplink opened on the row between two packet-path frames of a VOQ with none of the
// VOQ's packet-path frames in progress through the whole window, so the VOQ had to return to
// its circuit in between. A window that never opened, or one spanned by a packet-path frame,
// leaves the VOQ on the packet path.
function automatic bit sched_window_splits(input int row, input int path_ids[$],
                                           input longint after_ns, input longint until_ns);
  window_t w;
  longint close_ns;
  bit spanned;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.row != row || w.open_ns <= after_ns || w.slot_end_ns > until_ns) continue;
    close_ns = (w.down_cycle >= 0 && cycle_to_ns(w.down_cycle) < w.deadline_ns) ?
        cycle_to_ns(w.down_cycle) : w.deadline_ns;
    spanned = 0;
    foreach (path_ids[k])
      if (model.frames[path_ids[k]].leave_first_ns <= w.open_ns &&
          model.frames[path_ids[k]].leave_last_ns >= close_ns)
        spanned = 1;
    if (!spanned) return 1;
  end
  return 0;
endfunction

// A VOQ moves at most once between two slots that serve its row, and only while it holds a
// frame. Every run of packet-path frames not split as above needed a move of its own.
task automatic sched_starved_bounds(output int low, output int high);
  /*verilator no_inline_task*/
  int by_voq[longint][$];
  int ids[$];
  longint first_ns;
  longint last_ns;
  frame_t f;
  frame_t g;
  low  = 0;
  high = 0;
  foreach (model.frames[i])
    if (model.frames[i].fate == FATE_ELIGIBLE && model.counted(
            i
        ) && model.starve_ns[model.frames[i].cls] != 0)
      by_voq[(longint'(model.frames[i].dest)<<3)|model.frames[i].cls].push_back(i);
  foreach (by_voq[v]) begin
    ids = by_voq[v];
    first_ns = -1;
    last_ns = 0;
    foreach (ids[k]) begin
      f = model.frames[ids[k]];
      if (first_ns < 0 || f.arrive_last_ns < first_ns) first_ns = f.arrive_last_ns;
      if (f.departures == 0) last_ns = longint'(timebase_ns);
      else if (f.leave_last_ns > last_ns) last_ns = f.leave_last_ns;
    end
    high += 1 + sched_boundaries_between(int'(v >> 3), first_ns, last_ns);

    ids = ids.find(item)
        with (model.frames[item].departures > 0 && model.frames[item].out == NUM_PORTS);
    ids.sort() with (model.frames[item].leave_first_ns);
    foreach (ids[k]) begin
      g = model.frames[ids[k]];
      if (k == 0) low++;
      else if (sched_window_splits(
              int'(v >> 3), ids, model.frames[ids[k-1]].leave_first_ns, g.leave_first_ns
          ))
        low++;
    end
  end
endtask

// HANDBACK
// The packet path starts no frame of a row from HANDBACK_NS before a slot that serves it until
// that slot begins. The scoreboard sees only the boundaries already passed, so this is after the run.
function automatic int sched_handback_violations();
  int n;
  frame_t f;
  n = 0;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (f.departures == 0 || f.out != NUM_PORTS || !model.counted(i)) continue;
    foreach (model.served[k])
    if (model.served[k].row == f.dest &&
        f.leave_first_ns >= model.handback_start_ns(k) &&
        f.leave_first_ns < model.served[k].boundary_ns) begin
      n++;
      if (n <= 3)
        $display(
            "packet path: frame %0d of row %0d starts at %0d ns, slot serving it at %0d ns",
            i,
            f.dest,
            f.leave_first_ns,
            model.served[k].boundary_ns
        );
    end
  end
  return n;
endfunction

// REWOUND AGAINST THE DRAIN BOUNDARY
// An output gives back its frames only at a close: every frame it dispatched and had not started
// when the close was acknowledged, restored before its next dispatch. Once the block is idle
// every other dispatched frame has started, and every give-back was a restore at a VOQ head.
task automatic sched_check_rewound(output int total);
  /*verilator no_inline_task*/
  logic [31:0] v;
  longint restores;
  total = 0;
  check(htm_tb_rewind_pkg::seen, "no drain monitor bound, REWOUND cannot be checked");
  for (int o = 0; o < NUM_OUTPUTS; o++) begin
    read_reg(16'(RegOutCounters + 16'h20 * o + OffRewound), v);
    total += v;
    if (v != 0 || htm_tb_rewind_pkg::given_back(o) != 0)
      $display("%s REWOUND %0d, %0d unstarted at %0d closes, dispatched %0d, started %0d",
               sb.out_name(o), v, htm_tb_rewind_pkg::at_closes[o], htm_tb_rewind_pkg::closes[o],
               htm_tb_rewind_pkg::dispatched[o], htm_tb_rewind_pkg::started[o]);
    check(longint'(v) == htm_tb_rewind_pkg::at_closes[o], $sformatf(
          "%s REWOUND %0d, %0d frames dispatched and not started at its closes", sb.out_name(o),
          v, htm_tb_rewind_pkg::at_closes[o]));
    check(longint'(v) == htm_tb_rewind_pkg::given_back(o), $sformatf(
          "%s REWOUND %0d, %0d frames dispatched that never started", sb.out_name(o), v,
          htm_tb_rewind_pkg::given_back(o)));
    check(htm_tb_rewind_pkg::stray[o] == 0, $sformatf(
          "%s gave back %0d frames outside a close", sb.out_name(o), htm_tb_rewind_pkg::stray[o]));
  end
  restores = htm_tb_rewind_pkg::restored;
  $display("frames rewound: %0d, restores at the VOQ heads: %0d", total, restores);
  check(longint'(total) == restores, $sformatf(
        "REWOUND sums to %0d, %0d frames restored", total, restores));
endtask

// CHECKS AFTER THE DRAIN
task automatic sched_final_checks();
  /*verilator no_inline_task*/
  logic [31:0] v;
  int low;
  int high;
  int rewound_total;
  int violations;

  final_checks();

  read_reg(RegCommits, v);
  $display("commits applied: %0d (model %0d)", v, model.commits);
  check(v == model.commits, $sformatf("COMMITS %0d, expected %0d", v, model.commits));

  sched_check_rewound(rewound_total);

  sched_starved_bounds(low, high);
  read_reg(RegStarved, v);
  $display("VOQ moves to the packet path: %0d (expected %0d to %0d%s)", v, low, high,
           (sched_expected_starved >= 0) ? $sformatf(", exactly %0d", sched_expected_starved) : "");
  check(v >= low && v <= high, $sformatf("STARVED %0d outside %0d to %0d", v, low, high));
  if (sched_expected_starved >= 0)
    check(v == sched_expected_starved, $sformatf(
          "STARVED %0d, expected %0d", v, sched_expected_starved));

  $display("frames in progress at D: %0d, %0d truncated, truncating beat at most %0d cycles after D",
           htm_tb_sink_pkg::rule_frames, htm_tb_sink_pkg::rule_truncated,
           htm_tb_sink_pkg::rule_late_max);
  if (htm_tb_sink_pkg::rule_bound_max > -(1 << 30))
    $display("truncating beat offered at most %0d cycles after its bound (target 0 or less)",
             htm_tb_sink_pkg::rule_bound_max);
  sched_print_apb_waits();

  violations = sched_handback_violations();
  $display("packet-path frames started inside a handback lead: %0d (target 0)", violations);
  check(violations == 0, $sformatf(
        "%0d packet-path frames start inside the handback lead", violations));
endtask

// Frames of a row and class range that left on an output
function automatic int sched_departed(input int out, input int row, input int cls_lo,
                                      input int cls_hi);
  int n;
  n = 0;
  foreach (model.frames[i])
  if (model.frames[i].departures > 0 && model.frames[i].out == out &&
      (row < 0 || model.frames[i].dest == row) && model.frames[i].cls >= cls_lo &&
      model.frames[i].cls <= cls_hi)
    n++;
  return n;
endfunction

function automatic void sched_no_drain();
  ends_with_drain = 0;
endfunction

// 1. UTILIZATION IN LONG SLOTS
// Two uplinks serve rows 0 and 1, then rows 2 and 3, in slots of 20 us, into sinks paced to
// line rate. Four ports fill the four rows at line rate first, then at half, which is what the
// two uplinks carry on average.
task automatic test_sched_util();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int slot_len;
  slot_len = 20000;
  // sinks paced to line rate, so the uplink cannot beat the wire time with bus-rate beats
  traffic.sink_mode[0] = 1;
  traffic.sink_mode[1] = 1;
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = 3;
  sched_no_entries(rows);
  rows[0] = 0;
  rows[1] = 1;
  sched_slot(0, slot_len, rows);
  rows[0] = 2;
  rows[1] = 3;
  sched_slot(1, slot_len, rows);
  sched_start(2, 23000, 100);
  sched_traffic(0, 3, 100);
  wait_ns(22000);
  sched_traffic(0, 3, 50);
  wait_ns(4 * slot_len);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();
  check(meas_busy_windows >= 6, $sformatf(
        "only %0d windows with backlog over capacity, the utilization target is barely measured",
        meas_busy_windows
        ));
endtask

// 2. ONE THOUSAND SCHEDULE COMMITS UNDER TRAFFIC
// Each commit loads a table of one to three short slots whose rows move on by one, so every
// row is served once in eight commits. The scoreboard places every frame in a window of the
// table the controller model expects, so a commit applied at the wrong boundary shows.
task automatic test_sched_commits();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int commits;
  int slots;
  int slot_len;
  int group;
  int applied;
  logic [31:0] epoch_low;
  if (!$value$plusargs("commits=%d", commits)) commits = 1000;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  group = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  foreach (rows[u]) rows[u] = u * group;
  sched_slot(0, 1024, rows);
  sched_start(1, 1000, 100);
  sched_wait_applied();
  sched_traffic(0, NUM_PORTS - 1, 20);
  for (int k = 1; k <= commits; k++) begin
    sched_wait_applied();
    // the active epoch reads back the boundary at which the last table started
    if (k > 1) begin
      repeat (4) @(posedge clk);
      read_reg(RegEpochLoAct, epoch_low);
      check(epoch_low == u_optical.commit_boundaries[$][31:0], $sformatf(
            "EPOCH_LO_ACT %0d after commit %0d, expected the boundary %0d",
            epoch_low,
            k - 1,
            u_optical.commit_boundaries[$]
            ));
    end
    slots = (k % 5 == 0) ? 3 : (k % 3 == 0) ? 2 : 1;
    for (int s = 0; s < slots; s++) begin
      slot_len = 1024 + ((k * 37 + s * 101) % 5) * 64;
      foreach (rows[u]) rows[u] = ((k + s + u) % 11 == 10) ? -1 : u * group + ((k + s) % group);
      sched_slot(s, (k % 7 == 0) ? 400 : slot_len, rows);
    end
    u_optical.program_schedule(slots, longint'(k) * 1000, 80 + (k % 4) * 10);
    u_optical.commit(CommitSchedule);
    if (k % 100 == 0) $display("commit %0d written at %0d ns", k, timebase_ns);
  end
  sched_wait_applied();
  sched_stop_traffic();
  start_default_schedule(3000, 0);
  drain(drain_limit_ns);
  sched_final_checks();
  // the first start and the table of the drain are not counted
  applied = model.commits - 2;
  $display("schedule commits applied under traffic: %0d (target %0d)", applied, commits);
  check(applied == commits, $sformatf("%0d of %0d commits applied", applied, commits));
endtask

// 3. DRAIN START AT A COMMON BOUNDARY AND AT COMMIT BOUNDARIES
// Every circuit comes up in the boundary cycle itself. Every third slot a commit loads the
// table again with its rows turned by one uplink, so ready at a commit boundary must open the
// row of the new table.
task automatic test_sched_drain_start();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int group;
  int slots;
  int at_commit;
  int worst;
  int commits;
  window_t w;
  frame_t f;
  bit waiting;
  int row_ids[$];
  u_optical.gap_min_ns = 0;
  u_optical.gap_max_ns = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  group = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  slots = group;
  start_default_schedule(slot_ns, 2000);
  sched_traffic(0, NUM_PORTS - 1, 40);
  sched_start_bursts();
  commits = 0;
  for (int round = 0; round < 8; round++) begin
    wait_for_slot_time(300);
    wait_for_slot_time(300);
    commits++;
    for (int s = 0; s < slots; s++) begin
      foreach (rows[u]) begin
        rows[u] = ((u + commits) % NUM_PORTS) * group + ((s + u) % group);
        if (rows[u] >= NUM_DESTS) rows[u] = -1;
      end
      sched_slot(s, slot_ns, rows);
    end
    u_optical.program_schedule(slots, 0, 100);
    u_optical.commit(CommitSchedule);
    sched_wait_applied();
  end
  wait_ns(slot_ns);
  sched_end_bursts(16);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();

  // the windows opened in the boundary cycle of a commit
  at_commit = 0;
  worst = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    waiting = 0;
    foreach (u_optical.commit_boundaries[b])
    if (u_optical.commit_boundaries[b] == w.slot_start_ns) waiting = 1;
    if (!waiting) continue;
    check(cycle_to_ns(w.open_cycle - 1) < w.slot_start_ns, $sformatf(
          "uplink %0d opened at %0d ns, after the boundary cycle of %0d ns",
          w.uplink,
          w.open_ns,
          w.slot_start_ns
          ));
    waiting = 0;
    if (model.frames_of_row.exists(w.row)) row_ids = model.frames_of_row[w.row];
    else row_ids.delete();
    foreach (row_ids[k]) begin
      f = model.frames[row_ids[k]];
      if (f.departures > 0 && f.out < NUM_PORTS &&
            f.arrive_last_cycle + EnqueueAllowance <= w.open_cycle &&
            f.leave_first_cycle > w.open_cycle &&
            w.open_ns + 2 * DrainStartLimit + model.frame_wire_ns(
              f.len
          ) <= w.deadline_ns)
        waiting = 1;
    end
    if (!waiting) continue;
    at_commit++;
    if (w.first_beat_cycle < 0) worst = 1 << 30;
    else if (w.first_beat_cycle - w.open_cycle > worst)
      worst = int'(w.first_beat_cycle - w.open_cycle);
  end
  $display("windows opened at a commit boundary with a frame waiting: %0d", at_commit);
  $display("drain start max at commit boundaries: %0d cycles (target %0d)", worst, DrainStartLimit);
  check(worst <= DrainStartLimit, $sformatf("drain start %0d cycles at a commit boundary", worst));
  check(at_commit >= 2 * NUM_PORTS, $sformatf(
        "only %0d windows at commit boundaries had a frame waiting", at_commit));
  check(meas_windows_waiting >= 4 * NUM_PORTS, $sformatf(
        "only %0d windows had a frame waiting", meas_windows_waiting));
endtask

// 4. SLOTS SHORTER THAN EVERY HEAD FRAME
// Slots of 1,024 ns (programmed as 500) with a guard of 400 ns leave at most 584 ns after
// circuit_ready, less than the wire time of 7,400 bytes. First only such frames wait, then
// short frames of a lower class join them, then long slots drain everything.
task automatic test_sched_short_slot();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int sent_a;
  int sent_b_short;
  int sent_b_long;
  int crossing;
  frame_t f;
  traffic.dest_lo = 0;
  traffic.dest_hi = 3;
  sched_no_entries(rows);
  for (int u = 0; u < 4; u++) rows[u] = u;
  sched_slot(0, 500, rows);
  sched_start(1, 1000, 400);
  sched_wait_applied();

  // long frames only
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 7);
  traffic.len_min = 7400;
  traffic.len_max = MaxFrame;
  sched_traffic(0, 3, 30);
  wait_ns(10000);
  sched_stop_traffic();
  wait_ns(6000);
  sent_a = 0;
  for (int u = 0; u < NUM_PORTS; u++) sent_a += sb.tx_frames[u];
  $display("frames sent in short slots behind long heads: %0d (target 0)", sent_a);
  check(sent_a == 0, $sformatf("%0d frames left in slots too short for them", sent_a));

  // short frames of class 0 behind them
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 0);
  traffic.len_min = MinFrame;
  traffic.len_max = 1000;
  sched_traffic(0, 3, 20);
  wait_ns(10000);
  sched_stop_traffic();
  wait_ns(3000);
  sent_b_long  = 0;
  sent_b_short = 0;
  for (int u = 0; u < NUM_PORTS; u++) sent_b_long += sched_departed(u, -1, 7, 7);
  for (int u = 0; u < NUM_PORTS; u++) sent_b_short += sched_departed(u, -1, 0, 0);
  $display("short frames passed to in short slots: %0d", sent_b_short);
  $display("long frames sent in short slots: %0d (target 0)", sent_b_long);
  check(sent_b_long == 0, $sformatf("%0d long frames left in short slots", sent_b_long));
  check(sent_b_short > 0, "no short frame was sent while long heads did not fit");

  // long slots drain the rest
  for (int u = 0; u < 4; u++) rows[u] = u;
  sched_slot(0, 12000, rows);
  u_optical.program_schedule(1, 0, 100);
  u_optical.commit(CommitSchedule);
  drain(drain_limit_ns);
  sched_final_checks();

  crossing = 0;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (f.departures == 0 || f.out >= NUM_PORTS || f.window < 0) continue;
    if (f.leave_first_ns + model.frame_wire_ns(f.len) > model.windows[f.window].deadline_ns)
      crossing++;
  end
  $display("frames started that cross the deadline: %0d (target 0)", crossing);
  check(crossing == 0, $sformatf("%0d frames started that cross the deadline", crossing));
endtask

// 5. CIRCUIT LOSS IN THE MIDDLE OF A FRAME
// Row 5 waits with frames of four classes. Uplink 0 serves it first and loses its circuit
// three beats into a frame. Uplink 3 serves it in the next slot (schedule destination 9, which
// the remap table sends to row 5), then a long slot without it lets two classes starve.
task automatic test_sched_down_midframe();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int on_first;
  int on_second;
  int on_packet;
  row = 5;
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  for (int c = 0; c < NumClasses; c++)
    if (c == 0 || c == 5) begin
      u_apb.write_ok(RegClassBase + ClassStride * c + OffStarve, 3000);
      model.starve_ns[c] = 3000;
    end

  // schedule destinations 5 and 9 swap rows
  u_optical.program_remap(9, row);
  u_optical.program_remap(row, 9);
  u_optical.commit(CommitRemap);
  sched_no_entries(rows);
  rows[0] = 9;
  sched_slot(0, 4000, rows);
  sched_no_entries(rows);
  rows[3] = 9;
  sched_slot(1, 4000, rows);
  sched_no_entries(rows);
  rows[1] = 0;
  sched_slot(2, 12000, rows);

  // frames of four classes wait before the schedule starts
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c inside {0, 2, 5, 6});
  traffic.len_min = 2000;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = row;
  traffic.dest_hi = row;
  sched_traffic(0, 1, 50);
  wait_ns(8000);
  sched_stop_traffic();

  u_optical.mid_frame_pct = 100;
  u_optical.mid_frame_uplinks = 1;
  u_optical.mid_frame_beats = 3;
  sched_start(3, 1000, 100);
  sched_wait_applied();
  wait_for_slot_time(100);
  u_optical.mid_frame_pct = 0;
  drain(drain_limit_ns);
  sched_final_checks();

  on_first  = sched_departed(0, row, 0, 7);
  on_second = sched_departed(3, row, 0, 7);
  on_packet = sched_departed(NUM_PORTS, row, 0, 7);
  $display("frames of row %0d: uplink 0 %0d (%0d truncated), uplink 3 %0d, packet path %0d", row,
           on_first, sb.truncated[0], on_second, on_packet);
  check(sb.truncated[0] == 1, $sformatf(
        "uplink 0 truncated %0d frames, expected the one cut by circuit_down", sb.truncated[0]));
  check(on_second > 0, "no frame of the row left on the second uplink");
  check(on_packet > 0, "no frame of the row left on the packet path");
  check(sched_departed(NUM_PORTS, row, 2, 2) + sched_departed(NUM_PORTS, row, 6, 6) == 0,
        "a class with STARVE_NS zero left on the packet path");
endtask

// 6. HANDBACK WITH A MAXIMUM FRAME IN FLIGHT
// Row 6 class 2 receives maximum frames. Slot 0 (12 us) does not serve the row, so the VOQ
// starves after 2 us and leaves on a slow packet path. Slot 1 (16 us) serves it on uplink 2,
// with a handback lead of 300 ns, shorter than a frame on that packet path.
task automatic test_sched_handback();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int cls;
  int in_flight;
  int uplink_after;
  longint epoch;
  window_t w;
  frame_t f;
  int row_ids[$];
  row = 6;
  cls = 2;
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  u_apb.write_ok(RegClassBase + ClassStride * cls + OffStarve, 2000);
  model.starve_ns[cls] = 2000;
  u_apb.write_ok(RegHandback, 300);
  model.handback_ns = 300;
  traffic.sink_mode[NUM_PORTS] = 2;
  traffic.sink_ready_pct = 40;
  u_optical.gap_min_ns = 20;
  u_optical.gap_max_ns = 60;

  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(0, 12000, rows);
  sched_no_entries(rows);
  rows[2] = row;
  sched_slot(1, 16000, rows);
  epoch = longint'(timebase_ns) + 2000;
  u_optical.program_schedule(2, epoch, 100);
  u_optical.commit(CommitSchedule);

  // two rounds of traffic, ending halfway through the second slot of the second round
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == cls);
  traffic.len_min = MaxFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = row;
  traffic.dest_hi = row;
  wait_ns(2500);
  sched_traffic(0, 0, 60);
  while (longint'(timebase_ns) < epoch + 28000 + 12000 + 8000) @(posedge clk);
  sched_stop_traffic();
  // one move in each round with traffic; the second slot empties the VOQ every round
  sched_expected_starved = 2;
  drain(drain_limit_ns);
  sched_final_checks();

  in_flight = 0;
  uplink_after = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.row != row) continue;
    row_ids = model.frames_of_row[row];
    foreach (row_ids[k]) begin
      f = model.frames[row_ids[k]];
      if (f.departures == 0) continue;
      if (f.out == NUM_PORTS && f.leave_first_cycle < w.open_cycle &&
          f.leave_last_cycle > w.open_cycle)
        in_flight++;
      if (f.out == w.uplink && f.window == i) uplink_after++;
    end
  end
  $display("windows of row %0d opening with a packet-path frame in flight: %0d", row, in_flight);
  $display("frames of row %0d on its uplink after the handback: %0d", row, uplink_after);
  check(in_flight > 0, "no window opened with a packet-path frame of its row in flight");
  check(uplink_after > 0, "the row never returned to its uplink");
endtask

// 7. REMAP COMMITS UNDER TRAFFIC
// The default schedule runs while the remap table is committed again every two slots. Most
// tables are permutations. Every fourth sends two destinations to one row, so a slot may find
// a duplicate row. The last commit restores the identity before the drain.
task automatic test_sched_remap();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int map[MaxSchedDests];
  int a;
  int b;
  int t;
  int s;
  int commits;
  commits = 16;
  rng = new(seed * 64 + 60);
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  start_default_schedule(slot_ns, 1000);
  sched_traffic(0, NUM_PORTS - 1, 40);
  for (int d = 0; d < NUM_DESTS; d++) map[d] = d;
  for (int k = 0; k < commits; k++) begin
    wait_for_slot_time(200);
    if (k == commits - 1) begin
      for (int d = 0; d < NUM_DESTS; d++) map[d] = d;
    end else begin
      for (int n = 0; n < NUM_DESTS; n++) begin
        a = rng.range(0, NUM_DESTS - 1);
        b = rng.range(0, NUM_DESTS - 1);
        t = map[a];
        map[a] = map[b];
        map[b] = t;
      end
      if (k % 4 == 3) begin
        // two destinations of one slot of the default schedule on one row
        s = rng.range(0, u_optical.active_slots - 1);
        a = rng.range(0, NUM_PORTS - 1);
        b = (a + rng.range(1, NUM_PORTS - 1)) % NUM_PORTS;
        a = a * u_optical.active_slots + ((s + a) % u_optical.active_slots);
        b = b * u_optical.active_slots + ((s + b) % u_optical.active_slots);
        if (a < NUM_DESTS && b < NUM_DESTS) map[b] = map[a];
      end
    end
    for (int d = 0; d < NUM_DESTS; d++)
    if (u_optical.shadow_remap[d] != map[d]) u_optical.program_remap(d, map[d]);
    u_optical.commit((k % 5 == 2) ? (CommitRemap | CommitSchedule) : CommitRemap);
    sched_wait_applied();
  end
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();
  $display("duplicate rows seen: %0d", model.dup_rows);
  check(model.dup_rows > 0, "no remap table put two uplinks of a slot on one row");
endtask

// 8. SINK PATTERNS
// Uplink u serves row u in the first of two slots of 10 us, and nothing in the second. Port p
// sends to row p at 70% of line rate, more than the uplink carries, so every uplink works to
// its deadline. Uplinks 0 and 1 take a beat every cycle, 2 and 3 pace to line rate, 4 and 5
// are ready at random, 6 stalls at random and 7 nearly stops around each deadline.
task automatic test_sched_sinks();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  longint margin;
  longint worst_margin;
  int at_deadline;
  frame_t f;
  for (int u = 0; u < NUM_PORTS; u++)
    traffic.sink_mode[u] = (u < 2) ? 0 : (u < 4) ? 1 : (u < 6) ? 2 : (u == 6) ? 3 : 4;
  traffic.sink_ready_pct = 70;
  traffic.sink_stall_pct = 2;
  traffic.sink_stall_max = 60;
  check_drain_start = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  foreach (rows[u]) rows[u] = u;
  sched_slot(0, 10000, rows);
  sched_no_entries(rows);
  sched_slot(1, 10000, rows);
  sched_start(2, 1000, 100);
  foreach (traffic.port_dest[p]) traffic.port_dest[p] = p;
  sched_traffic(0, NUM_PORTS - 1, 70);
  wait_ns(60000);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();

  worst_margin = 1 << 30;
  at_deadline  = 0;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (f.departures == 0 || f.out >= NUM_PORTS || f.window < 0) continue;
    if (f.truncated) begin
      if (model.windows[f.window].down_cycle < 0) at_deadline++;
      continue;
    end
    // the sink held a beat before the deadline, so the frame may end after it
    if (sb.held_frames.exists(i)) continue;
    margin = model.windows[f.window].deadline_ns - f.leave_last_ns;
    if (margin < worst_margin) worst_margin = margin;
  end
  $display("last beat before the deadline min: %0d ns (target 0)", worst_margin);
  $display("frames truncated at the deadline: %0d", at_deadline);
  for (int u = 0; u < NUM_PORTS; u++)
    $display(
        "uplink %0d sink mode %0d: %0d frames, %0d truncated",
        u,
        traffic.sink_mode[u],
        sb.tx_frames[u],
        sb.truncated[u]
    );
  check(worst_margin >= 0, $sformatf(
        "a complete frame ended %0d ns after its deadline", -worst_margin));
  check(sb.truncated[NUM_PORTS-1] > 0, "no frame ran into a deadline on the stalling sink");
endtask

// 9. CIRCUIT JITTER AND EARLY LOSS
// Ready comes 0 to 3 us after the boundary of 5 us slots, sometimes after the deadline. Circuits
// are lost within 400 ns of ready, in the middle of a frame, or ready and down come together.
// Downs before ready and second readies after a loss must be ignored.
task automatic test_sched_jitter();
  /*verilator no_inline_task*/
  int rows  [NUM_PORTS];
  int slots;
  int group;
  u_optical.gap_min_ns = 0;
  u_optical.gap_max_ns = 5000;
  u_optical.down_pct = 40;
  u_optical.loss_min_ns = 0;
  u_optical.loss_max_ns = 400;
  u_optical.mid_frame_pct = 15;
  u_optical.mid_frame_beats = 2;
  u_optical.stray_down_pct = 20;
  u_optical.repeat_ready_pct = 50;
  u_optical.same_cycle_pct = 5;
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = 4 * NUM_PORTS - 1;
  slots = 4;
  for (int s = 0; s < slots; s++) begin
    foreach (rows[u]) rows[u] = s * NUM_PORTS + ((u + s) % NUM_PORTS);
    sched_slot(s, 5000, rows);
  end
  sched_start(slots, 1000, 100);
  sched_traffic(0, NUM_PORTS - 1, 30);
  wait_ns(40000);
  sched_stop_traffic();
  // steady circuits for the drain
  u_optical.gap_max_ns = 200;
  u_optical.down_pct = 0;
  u_optical.mid_frame_pct = 0;
  u_optical.stray_down_pct = 0;
  u_optical.same_cycle_pct = 0;
  drain(drain_limit_ns);
  sched_final_checks();
  $display("uplink frames truncated: %0d", sb.truncated.sum() - sb.truncated[NUM_PORTS]);
  check(sb.truncated.sum() > 0, "no circuit loss cut a frame");
endtask

// Every port at bus rate from SchedBurstLeadNs before each slot boundary to SchedBurstTailNs
// after it, and the base load of the test in between. A boundary counts when every port had a
// beat valid in every cycle from SchedBurstCheckBefore cycles before the boundary cycle to
// DrainStartLimit cycles after it.
task automatic sched_boundary_bursts();
  /*verilator no_inline_task*/
  int base_load[NUM_PORTS];
  longint boundary;
  longint boundary_cycle;
  bit busy;
  sched_burst_boundaries = 0;
  sched_burst_gaps = 0;
  while (sched_bursting) begin
    if (!u_optical.running && !u_optical.start_pending) begin
      @(posedge clk);
      continue;
    end
    boundary = u_optical.running ? u_optical.slot_end : u_optical.start_ns;
    if (longint'(timebase_ns) > boundary - SchedBurstLeadNs) begin
      while (longint'(timebase_ns) < boundary + SchedBurstTailNs) @(posedge clk);
      continue;
    end
    while (sched_bursting && longint'(timebase_ns) < boundary - SchedBurstLeadNs) @(posedge clk);
    if (!sched_bursting) break;
    foreach (base_load[p]) begin
      base_load[p] = traffic.load_pct[p];
      if (traffic.enable[p]) traffic.load_pct[p] = SchedBusLoad;
    end
    boundary_cycle = (boundary * 12 + 24) / 25;
    busy = 1;
    while (longint'(timebase_ns) < boundary + SchedBurstTailNs) begin
      @(posedge clk);
      if (longint'(cycle) >= boundary_cycle - SchedBurstCheckBefore &&
          longint'(cycle) <= boundary_cycle + DrainStartLimit && s_axis_tvalid != '1)
        busy = 0;
    end
    foreach (base_load[p]) traffic.load_pct[p] = base_load[p];
    if (busy) sched_burst_boundaries++;
    else sched_burst_gaps++;
  end
endtask

task automatic sched_start_bursts();
  /*verilator no_inline_task*/
  if (!sched_bus_bursts) return;
  sched_bursting = 1;
  fork
    sched_boundary_bursts();
  join_none
endtask

// The ports fall back to their base load before the drain, so the bursts end with the traffic.
task automatic sched_end_bursts(input int min_boundaries);
  /*verilator no_inline_task*/
  if (!sched_bus_bursts) return;
  sched_bursting = 0;
  $display("boundaries with every port at bus rate across them: %0d, with a port pausing: %0d",
           sched_burst_boundaries, sched_burst_gaps);
  check(sched_burst_boundaries >= min_boundaries, $sformatf(
        "only %0d boundaries had every port writing at bus rate", sched_burst_boundaries));
endtask

// WINDOW FIGURES OF THE NEW TESTS
// A window has a frame waiting when a frame of its row that left on an uplink had arrived in
// time to be served at the open and fits after the drain start.
function automatic bit sched_frame_waiting(input int index);
  window_t w;
  frame_t f;
  int row_ids[$];
  w = model.windows[index];
  if (!model.frames_of_row.exists(w.row)) return 0;
  row_ids = model.frames_of_row[w.row];
  foreach (row_ids[k]) begin
    f = model.frames[row_ids[k]];
    if (f.departures > 0 && f.out < NUM_PORTS &&
        f.arrive_last_cycle + EnqueueAllowance <= w.open_cycle &&
        f.leave_first_cycle > w.open_cycle &&
        w.open_ns + 2 * DrainStartLimit + model.frame_wire_ns(f.len) <= w.deadline_ns - SelectMarginNs)
      return 1;
  end
  return 0;
endfunction

function automatic int sched_drain_start_of(input int index);
  if (model.windows[index].first_beat_cycle < 0) return 1 << 30;
  return int'(model.windows[index].first_beat_cycle - model.windows[index].open_cycle);
endfunction

// A packet-path frame of the row in flight at the given time
function automatic int sched_packet_frame_at(input int row, input longint ns);
  foreach (model.frames[i])
  if (model.frames[i].departures > 0 && model.frames[i].out == NUM_PORTS &&
      model.frames[i].dest == row && model.frames[i].leave_first_ns <= ns &&
      model.frames[i].leave_last_ns > ns)
    return i;
  return -1;
endfunction

task automatic sched_print_apb_waits();
  /*verilator no_inline_task*/
  $display("APB accesses with wait states: %0d, longest %0d cycles (at %h)",
           u_apb.waited_accesses, u_apb.longest_wait, u_apb.longest_wait_addr);
  if (u_apb.latest_end_after_copy >= 0)
    $display("latest waited access completed %0d cycles after its boundary (target %0d)",
             u_apb.latest_end_after_copy, u_apb.SchedCopyCycles);
endtask

// 10. SINK STALLS IN THE LAST 100 NS BEFORE THE DEADLINE
// Port p fills row p at line rate and uplink u serves row u in every slot of 1,200 ns, into a
// sink paced to line rate, so each uplink is busy at its deadline. Every sink stalls once a
// window, from an offset of 0 to 48 cycles before the deadline cycle, on the next first, middle
// or last beat, for 1 to 64 cycles. The plans of the eight uplinks are staggered, so the slots
// sweep every offset and kind twice. The sinks check the truncation rule on every frame in
// progress at the deadline.
task automatic test_sched_stall_sweep();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int covered[3];
  int hits[3];
  string kinds[3];
  string missed;
  kinds = '{"first", "middle", "last"};
  check_drain_start = 0;
  for (int u = 0; u < NUM_PORTS; u++) begin
    traffic.sink_mode[u] = 5;
    htm_tb_sink_pkg::sweep_index[u] = u * 37;
  end
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  foreach (rows[u]) rows[u] = u;
  sched_slot(0, 1200, rows);
  sched_start(1, 3000, 100);
  foreach (traffic.port_dest[p]) traffic.port_dest[p] = p;
  sched_traffic(0, NUM_PORTS - 1, 100);
  wait_ns(50000);
  sched_stop_traffic();
  foreach (rows[u]) traffic.sink_mode[u] = 0;
  drain(drain_limit_ns);
  sched_final_checks();

  for (int k = 0; k < 3; k++) begin
    covered[k] = 0;
    hits[k] = 0;
    for (int i = 0; i <= htm_tb_sink_pkg::SweepCycles; i++) begin
      if (htm_tb_sink_pkg::stall_hits[k][i] > 0) covered[k]++;
      hits[k] += htm_tb_sink_pkg::stall_hits[k][i];
    end
    missed = "";
    for (int i = 0; i <= htm_tb_sink_pkg::SweepCycles; i++)
      if (htm_tb_sink_pkg::stall_hits[k][i] == 0) missed = $sformatf("%s %0d", missed, i);
    $display("stalls begun on a %s beat: %0d, at %0d of %0d offsets before the deadline cycle (missed:%s)",
             kinds[k], hits[k], covered[k], htm_tb_sink_pkg::SweepCycles + 1, missed);
    check(covered[k] >= 20, $sformatf(
          "stalls on %s beats reached only %0d offsets", kinds[k], covered[k]));
  end

  // A fit-checked uplink paced to line rate rarely has a middle beat in its last cycles before
  // the deadline, and a stall planned far out on a first beat begins at the next gap between
  // frames, so each kind misses some offsets. Every offset must still see a stall.
  missed = "";
  for (int i = 0; i <= htm_tb_sink_pkg::SweepCycles; i++)
    if (htm_tb_sink_pkg::stall_hits[0][i] + htm_tb_sink_pkg::stall_hits[1][i] +
        htm_tb_sink_pkg::stall_hits[2][i] == 0)
      missed = $sformatf("%s %0d", missed, i);
  $display("offsets with no stall:%s", (missed == "") ? " none" : missed);
  check(missed == "", $sformatf("no stall began at offsets%s", missed));
  $display("stalls that held a beat past D + TRUNC_LAG: %0d", htm_tb_sink_pkg::stalls_past_lag);
  check(htm_tb_sink_pkg::stalls_past_lag > 0, "no stall held a beat past D + TRUNC_LAG");
  check(htm_tb_sink_pkg::rule_truncated > 0, "no frame was truncated at a deadline");
endtask

// 11. COMMITS AND SHADOW ACCESSES DURING THE SCHEDULE COPY
// Tables of 64 slots, half of them written shorter than the copy and taken as 1,024 ns. Each
// round writes a table that differs from the live one in every entry and commits it, then in
// the cycles after its flip either commits again at once or changes a few entries and commits.
// The second table must be the live one with those changes, never a half-copied shadow.
function automatic int sched_copy_dest(input int u, input int s, input int k);
  int group;
  group = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  return u * group + ((s + u + k) % group);
endfunction

function automatic int sched_copy_duration(input int s, input int k);
  return ((s + k) % 2 == 0) ? 100 + 8 * (s % 8) : 1024 + 64 * ((s + k) % 4);
endfunction

task automatic sched_wait_flip(input int flips);
  /*verilator no_inline_task*/
  while (u_optical.commit_boundaries.size() == flips) @(posedge clk);
endtask

// Active (or shadow) entries of one slot against the controller model's live table
task automatic sched_compare_slot(input int s, input bit shadow, input string when);
  /*verilator no_inline_task*/
  logic [31:0] v;
  logic [31:0] expected;
  logic [15:0] base;
  base = (shadow ? RegSlot : RegSlotAct) + 16'h80 * s;
  read_reg(base, v);
  check(v == 32'(u_optical.active_duration[s]), $sformatf(
        "%s: %s DURATION_NS[%0d] reads %0d, live table %0d",
        when, shadow ? "shadow" : "active", s, v, u_optical.active_duration[s]));
  for (int u = 0; u < NUM_PORTS; u++) begin
    read_reg(base + 16'(4 + 4 * u), v);
    expected = (u_optical.active_entry[s][u] < 0) ? 0 : 32'h8000_0000 | u_optical.active_entry[s][u];
    check((v & (32'h8000_0000 | ((1 << DEST_W) - 1))) == expected, $sformatf(
          "%s: %s ENTRY[%0d][%0d] reads %h, live table %h",
          when, shadow ? "shadow" : "active", s, u, v, expected));
  end
endtask

task automatic test_sched_copy();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int rounds;
  int flips;
  int delay;
  int slots;
  logic [31:0] epoch_low;
  slots = 64;
  rounds = 12;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  for (int s = 0; s < slots; s++) begin
    foreach (rows[u]) rows[u] = sched_copy_dest(u, s, 0);
    sched_slot(s, sched_copy_duration(s, 0), rows);
  end
  sched_start(slots, 1000, 100);
  sched_wait_applied();
  sched_traffic(0, NUM_PORTS - 1, 30);
  u_apb.clear_waits();

  for (int r = 0; r < rounds; r++) begin
    // a table that differs from the live one in every entry
    for (int s = 0; s < slots; s++) begin
      foreach (rows[u]) rows[u] = sched_copy_dest(u, s, 2 * r + 1);
      sched_slot(s, sched_copy_duration(s, 2 * r + 1), rows);
    end
    flips = u_optical.commit_boundaries.size();
    u_optical.commit(CommitSchedule);
    sched_wait_flip(flips);

    // in the cycles after the flip: commit the live table again, or change slots 0 and 1 first
    delay = (r * 8) % 96;
    flips = u_optical.commit_boundaries.size();
    repeat (delay) @(posedge clk);
    if (r % 2 == 1) begin
      for (int s = 0; s < 2; s++) begin
        foreach (rows[u]) rows[u] = sched_copy_dest(u, s, 2 * r + 2);
        sched_slot(s, sched_copy_duration(s, 2 * r + 2), rows);
      end
    end
    u_optical.commit(CommitSchedule);
    $display("round %0d: second commit issued %0d cycles after the flip at %0d ns, written at %0d ns",
             r, delay, u_optical.commit_boundaries[$], cycle_to_ns(u_apb.done_cycle));
    sched_wait_flip(flips);

    // the shadow reads back as the live table, the first reads during the copy
    foreach (u_optical.active_duration[s])
      if (s < 2 || s == 31 || s == slots - 1) sched_compare_slot(s, 1, $sformatf("round %0d", r));
    read_reg(RegEpochLoAct, epoch_low);
    check(epoch_low == u_optical.commit_boundaries[$][31:0], $sformatf(
          "round %0d: EPOCH_LO_ACT %0d, expected the boundary %0d",
          r, epoch_low, u_optical.commit_boundaries[$]));
    if (r % 3 == 0)
      for (int s = 0; s < slots; s++) sched_compare_slot(s, 0, $sformatf("round %0d", r));
  end
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();
  sched_print_apb_waits();
endtask

// 12. COMMITS NEAR THE HANDBACK LEAD AND A SHORT SLOT BEFORE THE CIRCUIT
// Row 6 class 2 receives maximum frames faster than the packet path, paced to line rate,
// carries them, so a maximum frame is on the packet path whenever the row is starved. A table
// that opens the row on uplink 2 is committed just inside the lead of a boundary (it must wait
// for the next one) and just outside it (it applies at that boundary). Then a table with a
// slot of 1,024 ns before the slot of the row runs two rounds. Every circuit comes up in its
// boundary cycle.
task automatic sched_commit_near(input int lead_ns, input string what, output int boundary_index);
  /*verilator no_inline_task*/
  longint boundary;
  longint expected;
  int flips;
  boundary = u_optical.slot_end;
  if (longint'(timebase_ns) + lead_ns + 50 > boundary) begin
    wait_for_slot_time(0);
    boundary = u_optical.slot_end;
  end
  while (longint'(timebase_ns) < boundary - lead_ns) @(posedge clk);
  flips = u_optical.commit_boundaries.size();
  u_optical.commit(CommitSchedule);
  expected = (boundary - cycle_to_ns(u_apb.done_cycle) >= u_optical.commit_lead_ns()) ?
      boundary : boundary + u_optical.active_duration[u_optical.slot];
  $display("%s: COMMIT written %0d ns before the boundary at %0d ns (lead %0d ns)", what,
           boundary - cycle_to_ns(u_apb.done_cycle), boundary, u_optical.commit_lead_ns());
  sched_wait_flip(flips);
  boundary_index = u_optical.commit_boundaries.size() - 1;
  check(u_optical.commit_boundaries[$] == expected, $sformatf(
        "%s: the controller model applied the commit at %0d ns, expected %0d ns",
        what, u_optical.commit_boundaries[$], expected));
endtask

task automatic test_sched_handback_lead();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int cls;
  int commit_inside;
  int commit_outside;
  longint boundaries[$];
  string names[$];
  int index;
  int pp_frame;
  int worst;
  int opened;
  int in_flight;
  logic [31:0] epoch_low;
  row = 6;
  cls = 2;
  check_drain_start = 0;
  expect_packet_path = 1;
  u_apb.write_ok(RegClassBase + ClassStride * cls + OffStarve, 2000);
  model.starve_ns[cls] = 2000;
  traffic.sink_mode[NUM_PORTS] = 1;
  u_optical.gap_min_ns = 0;
  u_optical.gap_max_ns = 0;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == cls);
  traffic.len_min = MaxFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = row;
  traffic.dest_hi = row;

  // a table without the row
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(0, 6000, rows);
  sched_start(1, 1000, 100);
  sched_wait_applied();
  sched_traffic(0, 0, 100);
  sched_traffic(1, 1, 40);
  wait_ns(4000);

  // just inside the lead: the row opens one slot later
  sched_no_entries(rows);
  rows[2] = row;
  sched_slot(0, 4000, rows);
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(1, 6000, rows);
  u_optical.program_schedule(2, 0, 100);
  sched_commit_near(model.handback_ns + 32 - 24, "inside the lead", commit_inside);
  boundaries.push_back(u_optical.commit_boundaries[commit_inside]);
  names.push_back("commit inside the lead");
  repeat (4) @(posedge clk);
  read_reg(RegEpochLoAct, epoch_low);
  check(epoch_low == u_optical.commit_boundaries[commit_inside][31:0], $sformatf(
        "EPOCH_LO_ACT %0d after the commit inside the lead, expected %0d", epoch_low,
        u_optical.commit_boundaries[commit_inside]));

  // back to the table without the row, then just outside the lead
  wait_for_slot_time(500);
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(0, 6000, rows);
  u_optical.program_schedule(1, 0, 100);
  sched_commit_near(3000, "table without the row", index);
  wait_ns(3000);
  sched_no_entries(rows);
  rows[2] = row;
  sched_slot(0, 4000, rows);
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(1, 6000, rows);
  u_optical.program_schedule(2, 0, 100);
  sched_commit_near(model.handback_ns + 32 + 24, "outside the lead", commit_outside);
  boundaries.push_back(u_optical.commit_boundaries[commit_outside]);
  names.push_back("commit outside the lead");
  repeat (4) @(posedge clk);
  read_reg(RegEpochLoAct, epoch_low);
  check(epoch_low == u_optical.commit_boundaries[commit_outside][31:0], $sformatf(
        "EPOCH_LO_ACT %0d after the commit outside the lead, expected %0d", epoch_low,
        u_optical.commit_boundaries[commit_outside]));

  // a slot of 1,024 ns before the slot of the row, two rounds
  wait_for_slot_time(500);
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(0, 6000, rows);
  rows[1] = 21;
  sched_slot(1, 1024, rows);
  sched_no_entries(rows);
  rows[2] = row;
  sched_slot(2, 3000, rows);
  u_optical.program_schedule(3, 0, 100);
  sched_commit_near(3000, "table with the short slot", index);
  for (int round = 0; round < 2; round++) begin
    boundaries.push_back(u_optical.commit_boundaries[index] + longint'(round) * 10024 + 7024);
    names.push_back($sformatf("short slot, round %0d", round));
  end
  while (longint'(timebase_ns) < boundaries[$] + 3000) @(posedge clk);
  sched_stop_traffic();
  traffic.sink_mode[NUM_PORTS] = 0;
  drain(drain_limit_ns);
  sched_final_checks();

  // each case: a maximum packet-path frame of the row in flight at the handback start, and
  // the drain start of the window of the row at its boundary
  foreach (boundaries[b]) begin
    pp_frame = sched_packet_frame_at(row, boundaries[b] - model.handback_ns);
    in_flight = (pp_frame >= 0) ? model.frames[pp_frame].len : 0;
    opened = -1;
    foreach (model.windows[i])
    if (model.windows[i].row == row && model.windows[i].slot_start_ns == boundaries[b])
      opened = i;
    worst = (opened >= 0) ? sched_drain_start_of(opened) : 1 << 30;
    $display("%s: boundary %0d ns, packet-path frame in flight at the handback start %0d bytes, drain start %0d cycles (target %0d)",
             names[b], boundaries[b], in_flight, worst, DrainStartLimit);
    check(in_flight == MaxFrame, $sformatf(
          "%s: no maximum packet-path frame of row %0d in flight at the handback start",
          names[b], row));
    check(opened >= 0, $sformatf("%s: no window of row %0d at %0d ns", names[b], row, boundaries[b]));
    check(worst <= DrainStartLimit, $sformatf(
          "%s: drain start %0d cycles at the boundary %0d ns", names[b], worst, boundaries[b]));
  end
endtask

// 13. CIRCUIT_DOWN IN THE CYCLE OF A FIRST BEAT
// Row 5 waits with frames of one class. The sink of uplink 0 holds the first beat of its window
// one cycle and the circuit is lost in the cycle the sink takes it, while the next frame is
// already chosen. Uplink 4 serves the row in the next slot.
task automatic test_sched_down_first();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int first;
  int next_slot;
  window_t w;
  row = 5;
  exact_drops = 1;
  check_drain_start = 0;
  traffic.sink_mode[0] = 6;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 2);
  traffic.len_min = 1500;
  traffic.len_max = 3000;
  traffic.dest_lo = row;
  traffic.dest_hi = row;
  sched_no_entries(rows);
  rows[0] = row;
  sched_slot(0, 4000, rows);
  sched_no_entries(rows);
  rows[4] = row;
  sched_slot(1, 4000, rows);
  sched_no_entries(rows);
  rows[1] = 0;
  sched_slot(2, 4000, rows);
  sched_traffic(0, 0, 50);
  wait_ns(6000);
  sched_stop_traffic();
  u_optical.first_beat_down_uplinks = 1;
  sched_start(3, 1000, 100);
  sched_wait_applied();
  wait_for_slot_time(0);
  wait_for_slot_time(3000);
  drain(drain_limit_ns);
  sched_final_checks();

  first = -1;
  foreach (model.windows[i]) if (model.windows[i].uplink == 0 && first < 0) first = i;
  check(first >= 0, "uplink 0 never opened");
  if (first < 0) return;
  w = model.windows[first];
  $display("uplink 0: circuit_down in cycle %0d, first beat taken in cycle %0d, %0d frame(s), %0d truncated",
           w.down_cycle, w.first_beat_cycle, w.frames, w.truncated);
  check(w.down_cycle >= 0 && w.down_cycle == w.first_beat_cycle, $sformatf(
        "circuit_down in cycle %0d, not in the cycle of the first beat (%0d)", w.down_cycle,
        w.first_beat_cycle));
  check(w.frames == 1 && w.truncated == 1, $sformatf(
        "window of uplink 0 carried %0d frames, %0d truncated, expected one truncated",
        w.frames, w.truncated));
  next_slot = 0;
  foreach (model.frames[i])
  if (model.frames[i].departures > 0 && model.frames[i].out == 4 && model.frames[i].window >= 0 &&
      model.windows[model.frames[i].window].slot_count == w.slot_count + 1)
    next_slot++;
  $display("frames of row %0d on uplink 4 in the next slot: %0d", row, next_slot);
  check(next_slot > 0, "the row did not leave on uplink 4 in the next slot");
endtask

// 14. HANDBACK WITHOUT CIRCUIT_READY
// Row 6 class 2 is on the packet path. Slot 1 gives the row to uplink 2, but its circuit never
// comes up. The packet path starts nothing of the row from the handback lead to the end of
// that slot, and serves the row again from the next slot.
task automatic test_sched_no_ready();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int cls;
  int started;
  int resumed;
  int cases;
  longint first_after;
  longint worst_resume;
  frame_t f;
  bit waiting;
  row = 6;
  cls = 2;
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  u_apb.write_ok(RegClassBase + ClassStride * cls + OffStarve, 2000);
  model.starve_ns[cls] = 2000;
  u_optical.skip_ready_slot = 1;
  u_optical.skip_ready_uplinks = 1 << 2;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == cls);
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = row;
  traffic.dest_hi = row;
  sched_no_entries(rows);
  rows[1] = 20;
  sched_slot(0, 5000, rows);
  sched_no_entries(rows);
  rows[2] = row;
  sched_slot(1, 3000, rows);
  sched_no_entries(rows);
  rows[1] = 21;
  sched_slot(2, 5000, rows);
  sched_start(3, 1000, 100);
  sched_traffic(0, 0, 40);
  wait_ns(28000);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();

  started = 0;
  resumed = 0;
  cases = 0;
  worst_resume = 0;
  check(sched_departed(2, row, 0, 7) == 0, "a frame of the row left on uplink 2 without a circuit");
  foreach (u_optical.slot_entries[e]) begin
    if (u_optical.slot_entries[e].uplink != 2 || u_optical.slot_entries[e].row != row) continue;
    check(u_optical.slot_entries[e].window < 0, "uplink 2 opened without circuit_ready");
    waiting = 0;
    first_after = -1;
    foreach (model.frames[i]) begin
      f = model.frames[i];
      if (f.departures == 0 || f.out != NUM_PORTS || f.dest != row) continue;
      if (f.leave_first_ns >= u_optical.slot_entries[e].start_ns - model.handback_ns &&
          f.leave_first_ns < u_optical.slot_entries[e].end_ns) begin
        started++;
        if (started <= 3)
          $display("packet path: frame %0d of row %0d starts at %0d ns, in the handback of the slot %0d..%0d ns",
                   i, row, f.leave_first_ns, u_optical.slot_entries[e].start_ns,
                   u_optical.slot_entries[e].end_ns);
      end
      if (f.arrive_last_ns < u_optical.slot_entries[e].end_ns &&
          f.leave_first_ns >= u_optical.slot_entries[e].end_ns)
        waiting = 1;
      if (f.leave_first_ns >= u_optical.slot_entries[e].end_ns &&
          (first_after < 0 || f.leave_first_ns < first_after))
        first_after = f.leave_first_ns;
    end
    if (!waiting) continue;
    cases++;
    if (first_after >= 0 && first_after < u_optical.slot_entries[e].end_ns + 5000) resumed++;
    if (first_after - u_optical.slot_entries[e].end_ns > worst_resume)
      worst_resume = first_after - u_optical.slot_entries[e].end_ns;
  end
  $display("slots of row %0d without a circuit with frames waiting: %0d, served again in the next slot: %0d, first frame at most %0d ns after the slot",
           row, cases, resumed, worst_resume);
  $display("packet-path frames of row %0d started from the handback lead to the slot end: %0d (target 0)",
           row, started);
  check(started == 0, $sformatf("%0d packet-path frames start during the handback", started));
  check(cases >= 2, $sformatf("only %0d slots without a circuit had frames waiting", cases));
  check(resumed == cases, $sformatf(
        "the packet path served the row in the next slot after %0d of %0d slots", resumed, cases));
endtask

// 15. EVERY UPLINK OPENS AT ONE BOUNDARY
// Two slots of 2 us give uplink u rows u and u + NUM_PORTS, and every circuit comes up in the
// boundary cycle, so every uplink starts at once. Drain start is measured on each uplink.
task automatic test_sched_all_open();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int worst[NUM_PORTS];
  int measured[NUM_PORTS];
  int apart;
  longint open_at[longint];
  u_optical.gap_min_ns = 0;
  u_optical.gap_max_ns = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = 0;
  traffic.dest_hi = 2 * NUM_PORTS - 1;
  foreach (rows[u]) rows[u] = u;
  sched_slot(0, 2000, rows);
  foreach (rows[u]) rows[u] = u + NUM_PORTS;
  sched_slot(1, 2000, rows);
  sched_start(2, 3000, 100);
  sched_traffic(0, NUM_PORTS - 1, 60);
  sched_start_bursts();
  wait_ns(24000);
  sched_end_bursts(8);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();

  apart = 0;
  foreach (worst[u]) begin
    worst[u] = 0;
    measured[u] = 0;
  end
  foreach (model.windows[i]) begin
    if (!open_at.exists(model.windows[i].slot_start_ns))
      open_at[model.windows[i].slot_start_ns] = model.windows[i].open_cycle;
    else if (open_at[model.windows[i].slot_start_ns] != model.windows[i].open_cycle) apart++;
    if (!sched_frame_waiting(i)) continue;
    measured[model.windows[i].uplink]++;
    if (sched_drain_start_of(i) > worst[model.windows[i].uplink])
      worst[model.windows[i].uplink] = sched_drain_start_of(i);
  end
  check(apart == 0, $sformatf("%0d windows opened apart from the other uplinks of their slot", apart));
  for (int u = 0; u < NUM_PORTS; u++) begin
    $display("uplink %0d: drain start max %0d cycles over %0d windows (target %0d)", u, worst[u],
             measured[u], DrainStartLimit);
    check(measured[u] >= 8, $sformatf("uplink %0d: only %0d windows had a frame waiting", u,
          measured[u]));
    check(worst[u] <= DrainStartLimit, $sformatf("uplink %0d: drain start %0d cycles", u, worst[u]));
  end
endtask

// 16. A SCHEDULE STARTED INSIDE THE HANDBACK LEAD
// Row 9 class 7 is on the packet path, fed by every port at a quarter of line rate with frames
// of 64 to 200 bytes, so the packet path starts a frame of the row every few cycles. A table
// whose one slot gives the row to uplink 0 is committed with its epoch 208 to 508 ns ahead,
// well inside the handback lead of 1,180 ns. From the COMMIT write on, the packet path must
// start no frame of the row until that slot has ended.
task automatic test_sched_handback_idle();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int row;
  int cls;
  int lead_ns;
  int started;
  int earlier;
  longint epoch;
  longint commit_cycle;
  longint commit_ns;
  longint slot_end_ns;
  longint first_after;
  frame_t f;
  htm_tb_rng rng;
  row = 9;
  cls = 7;
  rng = new(seed * 64 + 61);
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  u_apb.write_ok(RegClassBase + ClassStride * cls + OffStarve, 200);
  model.starve_ns[cls] = 200;
  u_apb.write_ok(RegHandback, 1148);
  model.handback_ns = 1148;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == cls);
  traffic.len_min = MinFrame;
  traffic.len_max = 200;
  traffic.dest_lo = row;
  traffic.dest_hi = row;
  sched_traffic(0, NUM_PORTS - 1, 25);
  wait_ns(3000);
  repeat (rng.range(0, 200)) @(posedge clk);
  earlier = sched_departed(NUM_PORTS, row, cls, cls);
  check(earlier > 0, "no frame of the row on the packet path before the commit");

  // one slot serving the row, committed with its epoch inside the handback lead
  sched_no_entries(rows);
  rows[0] = row;
  sched_slot(0, 1500, rows);
  lead_ns = rng.range(208, 508);
  // the four writes after the epoch is taken and the COMMIT write take about 30 ns
  epoch = longint'(timebase_ns) + lead_ns + 30;
  u_optical.program_schedule(1, epoch, 100);
  u_optical.commit(CommitSchedule);
  commit_cycle = u_apb.done_cycle;
  commit_ns = cycle_to_ns(commit_cycle);
  slot_end_ns = epoch + 1500;
  $display("COMMIT written in cycle %0d at %0d ns, epoch %0d ns ahead, handback lead %0d ns",
           commit_cycle, commit_ns, epoch - commit_ns, model.handback_ns + 32);
  check(epoch - commit_ns >= 128 && epoch - commit_ns < model.handback_ns + 32, $sformatf(
        "epoch %0d ns after the COMMIT write, not inside the handback lead", epoch - commit_ns));

  // a few slots of the table, then a stop and the drain on the packet path
  while (longint'(timebase_ns) < slot_end_ns + 3 * 1500 + 200) @(posedge clk);
  sched_stop_traffic();
  stop_schedule();
  sched_wait_applied();
  drain(drain_limit_ns);
  sched_final_checks();

  started = 0;
  first_after = -1;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (f.departures == 0 || f.out != NUM_PORTS || f.dest != row || !model.counted(i)) continue;
    if (f.leave_first_cycle <= commit_cycle) continue;
    if (first_after < 0 || f.leave_first_cycle < first_after) first_after = f.leave_first_cycle;
    if (f.leave_first_ns >= slot_end_ns) continue;
    started++;
    if (started <= 3)
      $display("packet path: frame %0d of row %0d starts in cycle %0d, %0d cycles after the COMMIT write",
               i, row, f.leave_first_cycle, f.leave_first_cycle - commit_cycle);
  end
  $display("packet-path frames of row %0d before the commit: %0d, started from the COMMIT write to the end of the first slot: %0d (target 0)",
           row, earlier, started);
  if (first_after >= 0)
    $display("first packet-path frame of row %0d after the commit: %0d cycles after the COMMIT write, the first slot ends %0d ns after it",
             row, first_after - commit_cycle, slot_end_ns - commit_ns);
  check(started == 0, $sformatf(
        "%0d packet-path frames of row %0d start after the COMMIT write, inside the handback",
        started, row));
endtask

// 17. COMMIT WRITES THROUGH THE ALIASES OF ITS ADDRESS DURING THE COPY
// The default schedule runs under light traffic. Each round commits the live table again and,
// a few cycles after that commit applies, writes COMMIT at 0x0011, 0x0012 or 0x0013 with the
// schedule bit and a remap bit for two swapped destinations. The write arrives during the
// schedule copy, so it waits, and it must then act as a write to 0x0010.
task automatic test_commit_alias();
  /*verilator no_inline_task*/
  logic [31:0] v;
  logic [15:0] alias_addr;
  int flips;
  int first;
  int second;
  int delay;
  longint boundary_cycle;
  htm_tb_rng rng;
  rng = new(seed * 64 + 62);
  check_drain_start = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  start_default_schedule(slot_ns, 1000);
  sched_wait_applied();
  sched_traffic(0, NUM_PORTS - 1, 20);
  u_apb.clear_waits();

  for (int k = 1; k <= 3; k++) begin
    alias_addr = RegCommit | 16'(k);
    first = 2 * k;
    second = 2 * k + 1;
    wait_for_slot_time(500);
    u_optical.program_remap(first, u_optical.active_remap[second]);
    u_optical.program_remap(second, u_optical.active_remap[first]);
    flips = u_optical.commit_boundaries.size();
    u_optical.commit(CommitSchedule);
    sched_wait_flip(flips);
    boundary_cycle = u_optical.commit_boundary_cycles[$];

    flips = u_optical.commit_boundaries.size();
    delay = rng.range(0, 3);
    repeat (delay) @(posedge clk);
    u_optical.commit_to(alias_addr, CommitSchedule | CommitRemap);
    $display("COMMIT write to %h set up %0d cycles after the boundary cycle %0d, %0d wait states",
             alias_addr, u_apb.setup_cycles[0] - boundary_cycle, boundary_cycle,
             u_apb.wait_counts[0]);
    check(u_apb.wait_counts[0] > 0, $sformatf(
          "COMMIT write to %h %0d cycles after the boundary cycle did not wait for the copy",
          alias_addr, u_apb.setup_cycles[0] - boundary_cycle));
    expect_reg(RegCommit, CommitSchedule | CommitRemap, 32'h7, $sformatf(
               "COMMIT pending bits after a write to %h", alias_addr));
    sched_wait_flip(flips);
    repeat (4) @(posedge clk);
    expect_reg(RegCommit, 0, 32'h7, $sformatf("COMMIT pending bits after the commit written to %h",
               alias_addr));
    read_reg(RegEpochLoAct, v);
    check(v == u_optical.commit_boundaries[$][31:0], $sformatf(
          "EPOCH_LO_ACT %0d after the commit written to %h, expected the boundary %0d", v,
          alias_addr, u_optical.commit_boundaries[$]));
    expect_reg(RegRemapAct + 16'(4 * first), u_optical.active_remap[first], 32'(NUM_DESTS - 1),
               $sformatf("REMAP_ACT[%0d] after the commit written to %h", first, alias_addr));
    expect_reg(RegRemapAct + 16'(4 * second), u_optical.active_remap[second], 32'(NUM_DESTS - 1),
               $sformatf("REMAP_ACT[%0d] after the commit written to %h", second, alias_addr));
  end

  // the identity remap again before the drain
  for (int d = 0; d < NUM_DESTS; d++)
    if (u_optical.shadow_remap[d] != d) u_optical.program_remap(d, d);
  u_optical.commit(CommitRemap);
  sched_wait_applied();
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();
endtask

// 18. A SHADOW READ SET UP AT EVERY CYCLE AROUND THE END OF THE COPY
// Two-slot tables that differ in every word of their two slots are committed in turn. After
// each flip one word of the two slots is read with its setup phase a set number of cycles after
// the boundary cycle, from CopySweepFirst to CopySweepLast, one offset per commit. Every read
// must return the live table, waiting if it arrives during the copy.
localparam int CopySweepFirst = 16;
localparam int CopySweepLast = 56;

function automatic int copy_sweep_duration(input int s, input int k);
  return 1400 + 40 * ((s + k) % 4);
endfunction

task automatic copy_sweep_table(input int k);
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  for (int s = 0; s < 2; s++) begin
    foreach (rows[u]) rows[u] = ((s + k) % 3 == 2) ? -1 : sched_copy_dest(u, s, k);
    sched_slot(s, copy_sweep_duration(s, k), rows);
  end
endtask

task automatic test_copy_read_last();
  /*verilator no_inline_task*/
  logic [31:0] v;
  logic [31:0] expected;
  logic [31:0] mask;
  logic [15:0] addr;
  bit err;
  int flips;
  int slot;
  int word;
  int waited;
  longint boundary_cycle;
  check_drain_start = 0;
  copy_sweep_table(0);
  sched_start(2, 1000, 100);
  sched_wait_applied();
  waited = 0;

  for (int k = CopySweepFirst; k <= CopySweepLast; k++) begin
    copy_sweep_table(k - CopySweepFirst + 1);
    flips = u_optical.commit_boundaries.size();
    u_optical.commit(CommitSchedule);
    sched_wait_flip(flips);
    boundary_cycle = u_optical.commit_boundary_cycles[$];

    slot = (k / 9) % 2;
    word = k % 9;
    addr = RegSlot + 16'(16'h80 * slot + 4 * word);
    u_apb.read_at(boundary_cycle + k, addr, v, err);
    if (u_apb.wait_counts[0] > 0) waited++;
    if (word == 0) begin
      expected = 32'(u_optical.active_duration[slot]);
      mask = 32'hFFFF_FFFF;
    end else begin
      expected = (u_optical.active_entry[slot][word-1] < 0) ? 0 :
          32'h8000_0000 | u_optical.active_entry[slot][word-1];
      mask = 32'h8000_0000 | ((1 << DEST_W) - 1);
    end
    check(u_apb.setup_cycles[0] == boundary_cycle + k, $sformatf(
          "read of %h set up in cycle %0d, asked for %0d", addr, u_apb.setup_cycles[0],
          boundary_cycle + k));
    check(!err && (v & mask) == expected, $sformatf(
          "shadow %h set up %0d cycles after the boundary cycle %0d reads %h (PSLVERR %0d, %0d wait states), live table %h",
          addr, k, boundary_cycle, v, err, u_apb.wait_counts[0], expected));
  end
  $display("shadow reads set up %0d to %0d cycles after a commit boundary: %0d waited for the copy",
           CopySweepFirst, CopySweepLast, waited);
  check(waited > 0 && waited <= CopySweepLast - CopySweepFirst, $sformatf(
        "%0d of %0d reads waited, so the sweep did not cross the end of the copy", waited,
        CopySweepLast - CopySweepFirst + 1));

  stop_schedule();
  sched_wait_applied();
  drain(drain_limit_ns);
  sched_final_checks();
endtask

// 19. FIRST BEATS HELD INTO THE LAST NS THAT THEY FIT
// For the 4-port build. Port p sends frames of 64 to 1,700 bytes to row p, and uplink p serves
// the row in the first of two slots, so every window ends with a backlog. In the last 150 ns
// of a window each uplink sink holds the first beat of the next frame and takes it when the
// frame has 0 to 9 ns to spare, one more ns at each hold, and lets every other beat there
// wait a cycle. The uplink may then start the frame behind it while the margin of the held
// frame has run out. Nothing may start that does not fit, no complete frame may end late,
// and truncations follow the rule of the sinks.
task automatic test_p4_close_stall();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int fewest;
  check_drain_start = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = 1700;
  foreach (traffic.port_dest[p]) begin
    traffic.port_dest[p] = p;
    traffic.sink_mode[p] = 7;
  end
  foreach (rows[u]) rows[u] = u;
  sched_slot(0, 1100, rows);
  sched_no_entries(rows);
  sched_slot(1, 1024, rows);
  sched_start(2, 1000, 100);
  sched_wait_applied();
  sched_traffic(0, NUM_PORTS - 1, 50);
  wait_ns(60000);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();

  fewest = 1 << 30;
  for (int k = 0; k < htm_tb_sink_pkg::CloseSpareSteps; k++) begin
    $display("first beats taken with %0d ns to spare: %0d", htm_tb_sink_pkg::CloseSpareMin + k,
             htm_tb_sink_pkg::close_spare_hits[k]);
    if (htm_tb_sink_pkg::close_spare_hits[k] < fewest)
      fewest = htm_tb_sink_pkg::close_spare_hits[k];
  end
  $display("first beats held in the last 150 ns of a window: %0d", htm_tb_sink_pkg::close_holds);
  check(fewest >= 2, $sformatf("a time to spare of %0d to %0d ns was reached only %0d times",
        htm_tb_sink_pkg::CloseSpareMin,
        htm_tb_sink_pkg::CloseSpareMin + htm_tb_sink_pkg::CloseSpareSteps - 1, fewest));
endtask

// DRAIN START AFTER A TRUNCATED FRAME
// Uplink 0 serves row 3 in slot 0 and row 5 in slot 1 of 2 us each, with circuit_ready about
// two cycles after every boundary. A maximum frame of row 3 waits for slot 0 and starts there.
// In the first phase the sink holds tready low from 40 cycles after the boundary until 3
// cycles past the deadline, so the frame is truncated at the deadline with most of its cells
// unsent. In the second phase circuit_down cuts it 200 beats in. In the third the sink holds
// it from the same cycle as in the first, circuit_down comes 50 ns before the deadline and the
// sink takes beats again 8 cycles after the down. Each time a 64-byte frame of row 5 arrives
// 200 cycles into slot 0, and slot 1 must start it within DrainStartLimit of its circuit_ready.
localparam int TruncRow = 3;
localparam int TruncNextRow = 5;
localparam int TruncSlotNs = 2000;
localparam int TruncGuardNs = 100;
localparam int TruncReadyNs = 4;  // circuit_ready one or two cycles after the boundary
localparam int TruncHoldAfter = 40;  // cycles from the boundary to the start of the hold
localparam int TruncHoldPast = 3;  // cycles past the deadline cycle that the hold lasts
localparam int TruncShortAfter = 200;  // cycles into slot 0 at which the short frame is sent
localparam int TruncDownBeats = 200;
localparam int TruncDownLeadNs = 50;  // circuit_down this far ahead of the deadline
localparam int TruncDownHold = 8;  // cycles past the circuit_down cycle that the hold lasts
localparam int TruncSinkHold = 8;  // sink mode with tready low over a span of cycles
localparam int TruncSelectLeadNs = 48;  // selection rule, ns ahead of the selection

function automatic longint trunc_cycle_of(input longint ns);
  return (ns * 12 + 24) / 25;
endfunction

// Until the controller is in the given slot, then the cycle of that slot's boundary
task automatic trunc_wait_slot(input int s, output longint boundary_cycle);
  /*verilator no_inline_task*/
  @(posedge clk);
  while (!u_optical.running || u_optical.slot != s) @(posedge clk);
  boundary_cycle = trunc_cycle_of(u_optical.slot_start);
endtask

function automatic int trunc_frame(input int row, input int len, input longint after_cycle);
  foreach (model.frames[i])
  if (rate_in_run(i) && model.frames[i].dest == row && model.frames[i].len == len &&
      model.frames[i].arrive_first_cycle >= after_cycle)
    return i;
  return -1;
endfunction

// The window of slot 1 that follows a truncation, and its first beat against the target
task automatic trunc_check_phase(input string cause, input longint long_sent_cycle,
                                 input longint short_sent_cycle, input longint next_boundary);
  /*verilator no_inline_task*/
  int long_id;
  int short_id;
  int index;
  window_t w;
  frame_t f;
  long_id = trunc_frame(TruncRow, MaxFrame, long_sent_cycle);
  short_id = trunc_frame(TruncNextRow, MinFrame, short_sent_cycle);
  index = -1;
  foreach (model.windows[i])
    if (index < 0 && model.windows[i].uplink == 0 && model.windows[i].open_cycle >= next_boundary)
      index = i;
  check(long_id >= 0 && short_id >= 0 && index >= 0, $sformatf(
        "%s: frames %0d and %0d, window %0d not found", cause, long_id, short_id, index));
  if (long_id < 0 || short_id < 0 || index < 0) return;

  f = model.frames[long_id];
  $display("%s: frame of %0d bytes on uplink %0d, first beat in cycle %0d, last in cycle %0d, truncated %0d",
           cause, f.len, f.out, f.leave_first_cycle, f.leave_last_cycle, f.truncated);
  check(f.departures == 1 && f.out == 0 && f.truncated, $sformatf(
        "%s: frame of row %0d not truncated on uplink 0 (output %0d, marker %0d)", cause,
        TruncRow, f.out, f.truncated));
  if (cause != "the deadline")
    check(f.window >= 0 && model.windows[f.window].down_cycle >= 0 &&
          f.leave_last_cycle > model.windows[f.window].down_cycle, $sformatf(
          "%s: frame of row %0d ended in cycle %0d without a circuit_down before it", cause,
          TruncRow, f.leave_last_cycle));

  w = model.windows[index];
  f = model.frames[short_id];
  check(w.row == TruncNextRow && w.down_cycle < 0 &&
        f.arrive_last_cycle + EnqueueAllowance <= w.open_cycle &&
        w.open_ns + TruncSelectLeadNs + model.frame_wire_ns(f.len) <=
            w.deadline_ns - SelectMarginNs,
        $sformatf("%s: window of row %0d opened in cycle %0d without a fitting frame waiting",
                  cause, w.row, w.open_cycle));
  $display("%s: uplink 0 row %0d ready %0d cycles after the boundary, first beat %0d cycles after ready (target %0d)",
           cause, w.row, w.open_cycle - next_boundary, sched_drain_start_of(index),
           DrainStartLimit);
  check(sched_drain_start_of(index) <= DrainStartLimit, $sformatf(
        "uplink 0 (row %0d) after a frame truncated by %s: first beat %0d cycles after circuit_ready",
        w.row, cause, sched_drain_start_of(index)));
endtask

task automatic test_drain_start_after_trunc();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  longint boundary;
  longint deadline_ns;
  longint long_sent[3];
  longint short_sent[3];
  longint next_boundary[3];
  logic [31:0] v;
  exact_drops = 1;
  check_drain_start = 0;
  u_optical.gap_min_ns = TruncReadyNs;
  u_optical.gap_max_ns = TruncReadyNs;
  sched_no_entries(rows);
  rows[0] = TruncRow;
  sched_slot(0, TruncSlotNs, rows);
  rows[0] = TruncNextRow;
  sched_slot(1, TruncSlotNs, rows);
  sched_start(2, 1000, TruncGuardNs);

  for (int phase = 0; phase < 3; phase++) begin
    // the long frame of row 3 arrives in slot 1, out of its window
    trunc_wait_slot(1, boundary);
    long_sent[phase] = longint'(cycle);
    model.send_directed(0, TruncRow, 0, MaxFrame);

    // slot 0: the sink holds the frame past the deadline, or the circuit is lost in it
    boundary = trunc_cycle_of(u_optical.slot_end);
    deadline_ns = u_optical.slot_end + TruncSlotNs - TruncGuardNs;
    if (phase == 0) begin
      htm_tb_sink_pkg::hold_from[0] = boundary + TruncHoldAfter;
      htm_tb_sink_pkg::hold_to[0] = trunc_cycle_of(deadline_ns) + TruncHoldPast;
      traffic.sink_mode[0] = TruncSinkHold;
    end else if (phase == 1) begin
      traffic.sink_mode[0] = 0;
      u_optical.mid_frame_pct = 100;
      u_optical.mid_frame_uplinks = 1;
      u_optical.mid_frame_beats = TruncDownBeats;
    end else begin
      // the ready comes TruncReadyNs after the boundary and the loss is timed from it
      u_optical.down_pct = 100;
      u_optical.loss_min_ns = TruncSlotNs - TruncGuardNs - TruncReadyNs - TruncDownLeadNs;
      u_optical.loss_max_ns = u_optical.loss_min_ns;
      htm_tb_sink_pkg::hold_from[0] = boundary + TruncHoldAfter;
      htm_tb_sink_pkg::hold_to[0] = trunc_cycle_of(deadline_ns - TruncDownLeadNs) + TruncDownHold;
      traffic.sink_mode[0] = TruncSinkHold;
    end
    while (longint'(cycle) < boundary + TruncShortAfter) @(posedge clk);
    u_optical.mid_frame_pct = 0;
    u_optical.down_pct = 0;
    short_sent[phase] = longint'(cycle);
    model.send_directed(1, TruncNextRow, 0, MinFrame);

    // slot 1 serves row 5 into a ready sink
    trunc_wait_slot(1, next_boundary[phase]);
  end
  traffic.sink_mode[0] = 0;
  drain(drain_limit_ns);
  sched_final_checks();

  trunc_check_phase("the deadline", long_sent[0], short_sent[0], next_boundary[0]);
  trunc_check_phase("circuit_down", long_sent[1], short_sent[1], next_boundary[1]);
  trunc_check_phase("circuit_down near the deadline", long_sent[2], short_sent[2],
                    next_boundary[2]);
  read_reg(16'(RegOutCounters + 16'h0C), v);
  $display("uplink 0 TRUNCATED %0d (expected 3)", v);
  check(v == 3, $sformatf("uplink 0 TRUNCATED %0d, expected 3", v));
endtask

task automatic tests_sched(input string name, output bit found);
  /*verilator no_inline_task*/
  longint start_cycle;
  found = 1'b1;
  // Only the test with slots of 20 us holds the uplinks to the utilization target. The others
  // print it, but their slots are too short for it.
  if (name inside {"sched_commits", "sched_drain_start", "sched_short_slot", "sched_down_midframe",
                   "sched_handback", "sched_remap", "sched_sinks", "sched_jitter",
                   "sched_stall_sweep", "sched_copy", "sched_handback_lead", "sched_down_first",
                   "sched_no_ready", "sched_all_open", "sched_drain_start_bus",
                   "sched_all_open_bus", "sched_handback_idle", "commit_alias",
                   "copy_read_last", "p4_close_stall", "drain_start_after_trunc"})
    check_utilization = 0;
  start_cycle = longint'(cycle);
  case (name)
    "sched_util": test_sched_util();
    "sched_commits": test_sched_commits();
    "sched_drain_start": test_sched_drain_start();
    "sched_short_slot": test_sched_short_slot();
    "sched_down_midframe": test_sched_down_midframe();
    "sched_handback": test_sched_handback();
    "sched_remap": test_sched_remap();
    "sched_sinks": test_sched_sinks();
    "sched_jitter": test_sched_jitter();
    "sched_stall_sweep": test_sched_stall_sweep();
    "sched_copy": test_sched_copy();
    "sched_handback_lead": test_sched_handback_lead();
    "sched_down_first": test_sched_down_first();
    "sched_no_ready": test_sched_no_ready();
    "sched_all_open": test_sched_all_open();
    "sched_handback_idle": test_sched_handback_idle();
    "commit_alias": test_commit_alias();
    "copy_read_last": test_copy_read_last();
    "p4_close_stall": test_p4_close_stall();
    "drain_start_after_trunc": test_drain_start_after_trunc();
    "sched_drain_start_bus": begin
      sched_bus_bursts = 1;
      test_sched_drain_start();
    end
    "sched_all_open_bus": begin
      sched_bus_bursts = 1;
      test_sched_all_open();
    end
    "sched_start_bus60": test_sched_start_bus60();
    default: found = 1'b0;
  endcase
  if (found) begin
    sched_no_drain();
    $display("test cycles: %0d", longint'(cycle) - start_cycle);
  end
endtask

// 20. DRAIN START WITH EVERY PORT AT BUS RATE OVER A 60% LOAD
// Two slots of 2 us give uplink u row A(u) and then row B(u), 16 rows in all, assigned to the
// uplinks by the seed. Every port sends frames of 64 to 1,500 bytes of any class to those rows
// at 60% of line rate, and at bus rate from 300 ns before to 200 ns after every boundary.
// Every circuit comes up in its boundary cycle. Each window whose row holds a frame that fits
// at the ready must send its first beat within DrainStartLimit cycles of it.
localparam int StartBus60TrafficNs = 32000;
localparam int StartBus60FitLeadNs = 48;  // selection lead at the ready, nothing selected yet
localparam int StartBus60Printed = 12;  // late windows printed in full

// CELL WAITS
// A cell that does not wait is written a fixed lag after the beat that completes it, and the
// smallest lag of the run is taken as that lag. A cell queued behind one that waited is also
// written late, so its frame is left out as well, which can only leave windows unjudged.
bit start_bus60_waited[int];  // frames with a cell written after that lag
longint start_bus60_write_lag;

// Cycle of the beat that completes a cell, for a frame whose beats came back to back
function automatic longint sched_cell_last_beat(input int id, input int index);
  int beats;
  int beat;
  beats = (model.frames[id].len + BeatBytes - 1) / BeatBytes;
  beat = (2 * index + 1 < beats - 1) ? 2 * index + 1 : beats - 1;
  return model.frames[id].arrive_last_cycle - (beats - 1) + beat;
endfunction

function automatic bit sched_cell_judged(input cell_write_t c);
  frame_t f;
  if (c.id < 0) return 0;
  f = model.frames[c.id];
  if (f.arrive_last_cycle < 0 || f.arrive_first_cycle < 0) return 0;
  if (c.index == cells_of(f.len) - 1) return 1;
  return f.arrive_last_cycle - f.arrive_first_cycle == (f.len + BeatBytes - 1) / BeatBytes - 1;
endfunction

task automatic sched_find_cell_waits();
  /*verilator no_inline_task*/
  cell_write_t c;
  longint lag;
  start_bus60_waited.delete();
  start_bus60_write_lag = 1 << 30;
  foreach (model.log_writes[i]) begin
    c = model.log_writes[i];
    if (!sched_cell_judged(c)) continue;
    lag = c.cycle - sched_cell_last_beat(c.id, c.index);
    if (lag < start_bus60_write_lag) start_bus60_write_lag = lag;
  end
  foreach (model.log_writes[i]) begin
    c = model.log_writes[i];
    if (sched_cell_judged(c) &&
        c.cycle - sched_cell_last_beat(c.id, c.index) > start_bus60_write_lag)
      start_bus60_waited[c.id] = 1;
  end
  if (model.log_writes.size() == 0)
    $display("cell writes not seen, frames whose cells waited cannot be told apart");
  else
    $display("cell write lag %0d cycles, %0d frames with a cell written later", start_bus60_write_lag,
             start_bus60_waited.size());
endtask

// A frame fits at the ready when it was enqueued, its last beat came EnqueueAllowance cycles
// before the ready with none of its cells waiting, it had not started by then and it meets the
// selection rule at the ready with nothing selected before it.
function automatic bit sched_start_bus60_fit(input window_t w, input frame_t f);
  return f.departures > 0 && !start_bus60_waited.exists(f.id) &&
      f.arrive_last_cycle + EnqueueAllowance <= w.open_cycle && f.leave_first_cycle > w.open_cycle &&
      w.open_ns + StartBus60FitLeadNs + model.frame_wire_ns(f.len) <= w.deadline_ns - SelectMarginNs;
endfunction

function automatic int sched_start_bus60_fits(input int index);
  window_t w;
  int row_ids[$];
  int n;
  w = model.windows[index];
  if (!model.frames_of_row.exists(w.row)) return 0;
  row_ids = model.frames_of_row[w.row];
  n = 0;
  foreach (row_ids[k]) if (sched_start_bus60_fit(w, model.frames[row_ids[k]])) n++;
  return n;
endfunction

// The frame whose first beat opened the window on its uplink, or -1
function automatic int sched_first_frame_of(input int index);
  window_t w;
  int row_ids[$];
  w = model.windows[index];
  if (w.first_beat_cycle < 0 || !model.frames_of_row.exists(w.row)) return -1;
  row_ids = model.frames_of_row[w.row];
  foreach (row_ids[k])
  if (model.frames[row_ids[k]].out == w.uplink &&
      model.frames[row_ids[k]].leave_first_cycle == w.first_beat_cycle)
    return row_ids[k];
  return -1;
endfunction

task automatic sched_print_late_start(input int index, input int fitting);
  /*verilator no_inline_task*/
  window_t w;
  frame_t f;
  int first;
  int row_ids[$];
  longint last_arrival;
  bit [NumClasses-1:0] class_seen;
  string classes;
  w = model.windows[index];
  row_ids = model.frames_of_row[w.row];
  last_arrival = -1;
  class_seen = '0;
  foreach (row_ids[k]) begin
    f = model.frames[row_ids[k]];
    if (!sched_start_bus60_fit(w, f)) continue;
    class_seen[f.cls] = 1;
    if (f.arrive_last_cycle > last_arrival) last_arrival = f.arrive_last_cycle;
  end
  for (int c = 0; c < NumClasses; c++) if (class_seen[c]) classes = {classes, $sformatf(" %0d", c)};
  first = sched_first_frame_of(index);
  if (first < 0) begin
    $display("late window: uplink %0d row %0d slot %0d, ready in cycle %0d, no first beat in the window",
             w.uplink, w.row, w.slot, w.open_cycle);
  end else begin
    f = model.frames[first];
    $display("late window: uplink %0d row %0d slot %0d, ready in cycle %0d, first beat in cycle %0d (%0d cycles)",
             w.uplink, w.row, w.slot, w.open_cycle, w.first_beat_cycle,
             w.first_beat_cycle - w.open_cycle);
    $display("  first frame %0d: class %0d, %0d bytes, port %0d, last beat in cycle %0d (%0d cycles before the ready)%s",
             first, f.cls, f.len, f.port, f.arrive_last_cycle, w.open_cycle - f.arrive_last_cycle,
             sched_start_bus60_fit(w, f) ? "" : ", not one that fits");
  end
  $display("  %0d frames fit at the ready, of classes%s, the last with its last beat %0d cycles before it",
           fitting, classes, w.open_cycle - last_arrival);
endtask

task automatic test_sched_start_bus60();
  /*verilator no_inline_task*/
  int rows[NUM_PORTS];
  int order[2*NUM_PORTS];
  int pick;
  int swap;
  int fitting;
  int measured;
  int late;
  int apart;
  int start;
  int worst;
  int worst_index;
  string rows_text;
  window_t w;
  htm_tb_rng rng;
  rng = new(seed * 64 + 56);
  check_drain_start = 0;
  check_utilization = 0;
  sched_bus_bursts = 1;
  u_optical.gap_min_ns = 0;
  u_optical.gap_max_ns = 0;
  traffic.len_min = MinFrame;
  traffic.len_max = 1500;
  traffic.dest_lo = 0;
  traffic.dest_hi = 2 * NUM_PORTS - 1;

  // rows 0 to 2 x NUM_PORTS - 1 in an order of the seed
  foreach (order[i]) order[i] = i;
  for (int i = 2 * NUM_PORTS - 1; i > 0; i--) begin
    pick = rng.range(0, i);
    swap = order[i];
    order[i] = order[pick];
    order[pick] = swap;
  end
  foreach (rows[u]) rows[u] = order[u];
  sched_slot(0, 2000, rows);
  foreach (rows[u]) rows[u] = order[u+NUM_PORTS];
  sched_slot(1, 2000, rows);
  foreach (order[i])
    rows_text = {rows_text, $sformatf("%s%0d", (i == NUM_PORTS) ? " | " : " ", order[i])};
  $display("rows of slot 0 | slot 1 by uplink:%s", rows_text);
  sched_start(2, 3000, 100);
  sched_traffic(0, NUM_PORTS - 1, 60);
  sched_start_bursts();
  wait_ns(StartBus60TrafficNs);
  sched_end_bursts(StartBus60TrafficNs / 2000 - 2);
  sched_stop_traffic();
  drain(drain_limit_ns);
  sched_final_checks();
  sched_find_cell_waits();

  // windows opened in their boundary cycle, then those whose row held a frame that fits
  measured = 0;
  late = 0;
  apart = 0;
  worst = -1;
  worst_index = -1;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (cycle_to_ns(w.open_cycle - 1) >= w.slot_start_ns || w.open_ns < w.slot_start_ns) apart++;
    if (w.down_cycle >= 0 || traffic.sink_mode[w.uplink] != 0) continue;
    fitting = sched_start_bus60_fits(i);
    if (fitting == 0) continue;
    measured++;
    start = sched_drain_start_of(i);
    if (start > worst) begin
      worst = start;
      worst_index = i;
    end
    if (start > DrainStartLimit) begin
      late++;
      if (late <= StartBus60Printed) sched_print_late_start(i, fitting);
    end
    check(start <= DrainStartLimit, $sformatf(
          "uplink %0d row %0d: first beat %0d cycles after circuit_ready in cycle %0d", w.uplink,
          w.row, start, w.open_cycle));
  end
  check(apart == 0, $sformatf("%0d windows opened outside their boundary cycle", apart));
  $display("windows with a frame that fits at the ready: %0d of %0d, %0d later than %0d cycles",
           measured, model.windows.size(), late, DrainStartLimit);
  if (worst_index >= 0)
    $display("drain start max: %0d cycles (uplink %0d, row %0d, ready in cycle %0d, target %0d)",
             worst, model.windows[worst_index].uplink, model.windows[worst_index].row,
             model.windows[worst_index].open_cycle, DrainStartLimit);
  check(measured >= 8 * NUM_PORTS, $sformatf(
        "only %0d windows had a frame that fits at the ready", measured));
endtask
