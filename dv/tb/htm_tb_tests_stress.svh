// LONG RANDOM STRESS TESTS

localparam int StressPhaseMinNs = 600;
localparam int StressPhaseMaxNs = 3000;
localparam int StressStartLeadNs = 1500;  // longer than the handback lead, so a restart keeps it
localparam int StressSlotsMax = 6;
localparam int StressSlotMinNs = 1024;
localparam int StressSlotMaxNs = 6000;
localparam int StressDrainSlotNs = 3000;
localparam int StressDrainGapNs = 200;  // latest circuit_ready after a boundary in the drain
localparam int StressDrainRatePct = 50;  // of line rate over a window, half the 95% target
localparam int StressDrainMarginNs = 5000;  // cell returns and the FREE_CELLS polls of the drain

// STRESS STATE
htm_tb_rng stress_rng;
bit stress_polling;
bit stress_poll_running;
longint stress_last[int];  // last value read of each counter, by address
int stress_reads;
int stress_phases;
int stress_schedule_commits;
int stress_remap_commits;
int stress_stops;
int stress_resets;
longint stress_drain_ns;
longint stress_drain_bound_ns;
int stress_short_pct;  // slots written as 500 ns, +stress_short_pct
int stress_watch = -1;
logic [31:0] stress_watched;

// REGISTERS DURING TRAFFIC
// Counters never decrease, FREE_CELLS never exceeds NUM_CELLS, ERR_STATUS.HEADROOM never rises
// under the MAC contract, and bits outside the fields read zero. Every read must complete
// without wait states, which the APB master checks.
task automatic stress_read(input logic [15:0] addr, output logic [31:0] data);
  /*verilator no_inline_task*/
  bit err;
  logic [31:0] seen;
  // +stress_watch=ADDR reads one register in place of every read, so the timing stays
  if (stress_watch >= 0) begin
    u_apb.read(16'(stress_watch), seen, err);
    if (seen != stress_watched)
      $display("watch: %h reads %0d at %0d ns (cycle %0d)", stress_watch, seen, timebase_ns, cycle);
    stress_watched = seen;
    data = (addr == RegFreeCells) ? NUM_CELLS : 0;
    return;
  end
  u_apb.read(addr, data, err);
  stress_reads++;
  check(!err, $sformatf("read of %h during traffic gave PSLVERR", addr));
endtask

task automatic stress_count(input logic [15:0] addr, input longint value, input string what);
  /*verilator no_inline_task*/
  if (stress_last.exists(int'(addr)))
    check(value >= stress_last[int'(addr)], $sformatf(
          "%s (%h) reads %0d after %0d", what, addr, value, stress_last[int'(addr)]));
  stress_last[int'(addr)] = value;
endtask

task automatic stress_poll();
  /*verilator no_inline_task*/
  htm_tb_rng r;
  logic [31:0] v;
  logic [31:0] high;
  logic [15:0] addr;
  int offset;
  r = new(seed * 64 + 63);
  stress_poll_running = 1;
  stress_last.delete();
  rate_min_free = NUM_CELLS;
  while (stress_polling) begin
    case (r.range(0, 6))
      0: begin
        stress_read(RegFreeCells, v);
        check(v <= NUM_CELLS, $sformatf("FREE_CELLS %0d above NUM_CELLS", v));
        if (int'(v) < rate_min_free) rate_min_free = int'(v);
      end
      1, 2: begin
        offset = 4 * r.range(0, 11);
        if (offset == 8) offset = 4;
        addr = 16'(RegPortCounters + 16'h40 * r.range(0, NUM_PORTS - 1) + offset);
        stress_read(addr, v);
        high = 0;
        if (offset == 4) stress_read(addr + 4, high);
        stress_count(addr, {high, v}, "port counter");
      end
      3: begin
        offset = 4 * r.range(0, 4);
        if (offset == 8) offset = 4;
        addr = 16'(RegOutCounters + 16'h20 * r.range(0, NUM_OUTPUTS - 1) + offset);
        stress_read(addr, v);
        high = 0;
        if (offset == 4) stress_read(addr + 4, high);
        stress_count(addr, {high, v}, "output counter");
      end
      4: begin
        addr = 16'(RegCommits + 4 * r.range(0, 2));
        stress_read(addr, v);
        stress_count(addr, v, "global counter");
      end
      5: begin
        stress_read(RegStatus, v);
        check((v & ~32'h3F01) == 0, $sformatf("STATUS %h has bits outside its fields", v));
        stress_read(RegCommit, v);
        check((v & ~32'h7) == 0, $sformatf("COMMIT %h has bits outside its fields", v));
      end
      default: begin
        stress_read(RegErrStatus, v);
        check((v & ~32'hF) == 0 && !v[2], $sformatf(
              "ERR_STATUS %h during traffic, HEADROOM must stay clear", v));
      end
    endcase
    // leave the bus free at the next edge, so the controller model gets its turn
    repeat (r.range(2, 24)) @(posedge clk);
  end
  stress_poll_running = 0;
endtask

task automatic stress_start_poll();
  /*verilator no_inline_task*/
  stress_polling = 1;
  fork
    stress_poll();
  join_none
  @(posedge clk);
endtask

task automatic stress_stop_poll();
  /*verilator no_inline_task*/
  stress_polling = 0;
  while (stress_poll_running) @(posedge clk);
endtask

// CLASS REGISTERS
// STARVE_NS, PRIO and WDRR_QUANTUM once per reset, because the scoreboard judges a packet-path
// frame by the STARVE_NS of its class at its first beat.
task automatic stress_setup();
  /*verilator no_inline_task*/
  int quanta[4];
  quanta = '{256, 1500, 4096, 9216};
  for (int c = 0; c < NumClasses; c++) begin
    model.starve_ns[c] = stress_rng.percent(50) ? stress_rng.range(1500, 8000) : 0;
    u_apb.write_ok(16'(RegClassBase + ClassStride * c + OffStarve), 32'(model.starve_ns[c]));
    u_apb.write_ok(16'(RegClassBase + ClassStride * c), 32'(stress_rng.range(0, 7)));
    u_apb.write_ok(16'(RegClassBase + ClassStride * c + OffQuantum),
                   32'(quanta[stress_rng.range(0, 3)]));
  end
  model.handback_ns = stress_rng.range(300, 1024);
  u_apb.write_ok(RegHandback, 32'(model.handback_ns));
  traffic.xoff_delay_ns = adm_mac_delay();
  $display("stress setup: handback %0d ns, STARVE_NS %0d %0d %0d %0d %0d %0d %0d %0d",
           model.handback_ns, model.starve_ns[0], model.starve_ns[1], model.starve_ns[2],
           model.starve_ns[3], model.starve_ns[4], model.starve_ns[5], model.starve_ns[6],
           model.starve_ns[7]);
endtask

// PHASE SETTINGS
task automatic stress_pick_traffic();
  /*verilator no_inline_task*/
  int width;
  int cls;
  int bad[5];
  bad = '{0, 0, 5, 15, 30};
  case (stress_rng.range(0, 7))
    0: begin
      traffic.len_min = MinFrame;
      traffic.len_max = MinFrame;
    end
    1: begin
      traffic.len_min = MinFrame + 1;
      traffic.len_max = MinFrame + 1;
    end
    2: begin
      traffic.len_min = MaxFrame;
      traffic.len_max = MaxFrame;
    end
    3: begin
      traffic.len_min = MinFrame;
      traffic.len_max = 256;
    end
    default: begin
      traffic.len_min = MinFrame;
      traffic.len_max = MaxFrame;
    end
  endcase
  traffic.len_edge_pct = 20 * stress_rng.range(0, 3);

  // every row, or a few rows that several ports share
  if (stress_rng.percent(35)) begin
    width = stress_rng.range(1, 4);
    traffic.dest_lo = stress_rng.range(0, NUM_DESTS - width);
    traffic.dest_hi = traffic.dest_lo + width - 1;
  end else begin
    traffic.dest_lo = 0;
    traffic.dest_hi = NUM_DESTS - 1;
  end

  // one class, so that the ports meet in one VOQ, or a random set
  if (stress_rng.percent(25)) begin
    cls = stress_rng.range(0, NumClasses - 1);
    foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == cls);
  end else begin
    foreach (traffic.class_enable[c]) traffic.class_enable[c] = stress_rng.percent(70);
    traffic.class_enable[stress_rng.range(0, NumClasses-1)] = 1;
  end

  traffic.bad_pct = bad[stress_rng.range(0, 4)];
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = stress_rng.percent(15) ? 0 : stress_rng.range(10, 100);
    traffic.enable[p]   = traffic.load_pct[p] > 0;
  end
endtask

task automatic stress_pick_sinks();
  /*verilator no_inline_task*/
  foreach (traffic.sink_mode[o])
    traffic.sink_mode[o] = stress_rng.percent(40) ? 0 :
        stress_rng.range(1, (o < NUM_PORTS) ? 4 : 3);
  traffic.sink_ready_pct = stress_rng.range(20, 90);
  traffic.sink_stall_pct = stress_rng.range(1, 5);
  traffic.sink_stall_max = stress_rng.range(5, 120);
endtask

task automatic stress_pick_circuits();
  /*verilator no_inline_task*/
  u_optical.gap_min_ns = stress_rng.range(0, 100);
  u_optical.gap_max_ns = stress_rng.percent(30) ? stress_rng.range(500, 3000) : 200;
  u_optical.down_pct = 5 * stress_rng.range(0, 6);
  u_optical.loss_min_ns = stress_rng.range(0, 100);
  u_optical.loss_max_ns = stress_rng.percent(50) ? 400 : -1;
  u_optical.mid_frame_pct = 5 * stress_rng.range(0, 6);
  u_optical.mid_frame_uplinks = -1;
  u_optical.mid_frame_beats = stress_rng.range(1, 8);
  u_optical.stray_down_pct = 5 * stress_rng.range(0, 4);
  u_optical.repeat_ready_pct = 10 * stress_rng.range(0, 5);
  u_optical.same_cycle_pct = stress_rng.range(0, 5);
endtask

function automatic void stress_print_phase();
  string sinks;
  string classes;
  sinks = "";
  classes = "";
  foreach (traffic.sink_mode[o]) sinks = $sformatf("%s%0d", sinks, traffic.sink_mode[o]);
  foreach (traffic.class_enable[c]) classes = $sformatf("%s%0d", classes, traffic.class_enable[c]);
  $display(
      "phase at %0d ns: lengths %0d..%0d (%0d%% at the edges), rows %0d..%0d, classes %s, bad %0d%%, sinks %s, ready %0d..%0d ns, down %0d%%, mid-frame %0d%% after %0d beats",
      timebase_ns, traffic.len_min, traffic.len_max, traffic.len_edge_pct, traffic.dest_lo,
      traffic.dest_hi, classes, traffic.bad_pct, sinks, u_optical.gap_min_ns,
      u_optical.gap_max_ns, u_optical.down_pct, u_optical.mid_frame_pct,
      u_optical.mid_frame_beats);
endfunction

// Circuits that behave, for the drain
function automatic void stress_steady();
  u_optical.gap_min_ns = 40;
  u_optical.gap_max_ns = StressDrainGapNs;
  u_optical.down_pct = 0;
  u_optical.mid_frame_pct = 0;
  u_optical.stray_down_pct = 0;
  u_optical.repeat_ready_pct = 0;
  u_optical.same_cycle_pct = 0;
  foreach (traffic.sink_mode[o]) traffic.sink_mode[o] = 0;
endfunction

// SCHEDULE AND REMAP TABLES
// A table of one to six slots with random rows, some entries invalid and some rows twice
task automatic stress_program_table();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  int slots;
  int duration;
  int lead;
  int guard;
  string text;
  slots = stress_rng.range(1, StressSlotsMax);
  text  = "";
  for (int s = 0; s < slots; s++) begin
    foreach (entries[u])
      entries[u] = stress_rng.percent(15) ? -1 : stress_rng.range(0, NUM_DESTS - 1);
    // a duration below the minimum is taken as 1,024 ns
    duration = stress_rng.percent(stress_short_pct) ? 500 :
        stress_rng.range(StressSlotMinNs, StressSlotMaxNs);
    sched_slot(s, duration, entries);
    text = $sformatf("%s %0d (", text, duration);
    foreach (entries[u]) text = $sformatf("%s%s%0d", text, (u > 0) ? " " : "", entries[u]);
    text = {text, ")"};
  end
  lead = stress_rng.range(StressStartLeadNs, 2 * StressStartLeadNs);
  guard = stress_rng.range(80, 300);
  u_optical.program_schedule(slots, longint'(timebase_ns) + lead, guard);
  $display("table at %0d ns: slots of%s ns, guard %0d ns", timebase_ns, text,
           u_optical.shadow_guard);
endtask

task automatic stress_program_remap();
  /*verilator no_inline_task*/
  int map[MaxSchedDests];
  int a;
  int b;
  int t;
  for (int d = 0; d < NUM_DESTS; d++) map[d] = u_optical.shadow_remap[d];
  repeat (stress_rng.range(1, 8)) begin
    a = stress_rng.range(0, NUM_DESTS - 1);
    b = stress_rng.range(0, NUM_DESTS - 1);
    t = map[a];
    map[a] = map[b];
    map[b] = t;
  end
  // two schedule destinations on one row, drawn one at a time so every simulator draws alike
  if (stress_rng.percent(30)) begin
    a = stress_rng.range(0, NUM_DESTS - 1);
    b = stress_rng.range(0, NUM_DESTS - 1);
    map[a] = map[b];
  end
  for (int d = 0; d < NUM_DESTS; d++)
    if (u_optical.shadow_remap[d] != map[d]) u_optical.program_remap(d, map[d]);
endtask

// One commit at a time, so that the controller model times every table from its own write
task automatic stress_table_event();
  /*verilator no_inline_task*/
  int roll;
  if (u_optical.schedule_pending || u_optical.remap_pending || u_optical.start_pending) return;
  if (!u_optical.running) begin
    stress_program_table();
    if (stress_rng.percent(30)) stress_program_remap();
    u_optical.commit(CommitSchedule | CommitRemap);
    stress_schedule_commits++;
    return;
  end
  roll = stress_rng.range(0, 99);
  if (roll < 30) begin
    stress_program_table();
    u_optical.commit(CommitSchedule);
    stress_schedule_commits++;
  end else if (roll < 45) begin
    stress_program_remap();
    u_optical.commit(CommitRemap);
    stress_remap_commits++;
  end else if (roll < 55) begin
    stress_program_table();
    stress_program_remap();
    u_optical.commit(CommitSchedule | CommitRemap);
    stress_schedule_commits++;
    stress_remap_commits++;
  end else if (roll < 59) begin
    stop_schedule();
    stress_stops++;
  end
endtask

// TRAFFIC PHASES
task automatic stress_traffic(input int duration_ns);
  /*verilator no_inline_task*/
  longint end_ns;
  longint phase_ns;
  end_ns = longint'(timebase_ns) + duration_ns;
  while (longint'(timebase_ns) < end_ns) begin
    stress_phases++;
    stress_pick_traffic();
    stress_pick_sinks();
    stress_pick_circuits();
    stress_print_phase();
    stress_table_event();
    phase_ns = stress_rng.range(StressPhaseMinNs, StressPhaseMaxNs);
    if (longint'(timebase_ns) + phase_ns > end_ns) phase_ns = end_ns - longint'(timebase_ns);
    if (phase_ns > 0) wait_ns(phase_ns);
  end
endtask

// DRAIN
// Every row gets one window a round of the default schedule. A row needs its backlog over half
// of line rate in the window it can use (slot less guard, latest ready, drain start and one
// maximum frame of tail), plus one round to reach its first window. The slowest row sets the
// bound. A drain that takes longer counts as a hang.
function automatic longint stress_drain_bound();
  longint backlog[int];
  longint usable_ns;
  longint per_window_ns;
  longint round_ns;
  longint windows;
  longint worst_ns;
  frame_t f;
  usable_ns = StressDrainSlotNs - u_optical.active_guard - StressDrainGapNs -
      cycle_to_ns(DrainStartLimit + 1) - model.frame_wire_ns(MaxFrame);
  per_window_ns = usable_ns * StressDrainRatePct / 100;
  round_ns = longint'(slots_in_schedule) * StressDrainSlotNs;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (!model.counted(i) || f.fate != FATE_ELIGIBLE || f.departures > 0) continue;
    if (!backlog.exists(f.dest)) backlog[f.dest] = 0;
    backlog[f.dest] += model.frame_wire_ns(f.len);
  end
  worst_ns = round_ns;
  foreach (backlog[r]) begin
    windows = (backlog[r] + per_window_ns - 1) / per_window_ns;
    if ((windows + 1) * round_ns > worst_ns) worst_ns = (windows + 1) * round_ns;
  end
  return worst_ns + StressDrainMarginNs;
endfunction

task automatic stress_drain();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  int slots;
  int dest;
  longint start_ns;
  stress_steady();
  sched_wait_applied();

  // identity remap and the default schedule, in one commit
  slots = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  slots_in_schedule = slots;
  for (int s = 0; s < slots; s++) begin
    for (int u = 0; u < NUM_PORTS; u++) begin
      dest = u * slots + ((s + u) % slots);
      entries[u] = (dest < NUM_DESTS) ? dest : -1;
    end
    sched_slot(s, StressDrainSlotNs, entries);
  end
  u_optical.program_schedule(slots, longint'(timebase_ns) + StressStartLeadNs, 100);
  for (int d = 0; d < NUM_DESTS; d++)
    if (u_optical.shadow_remap[d] != d) u_optical.program_remap(d, d);
  u_optical.commit(CommitSchedule | CommitRemap);
  sched_wait_applied();

  stress_drain_bound_ns = stress_drain_bound();
  start_ns = longint'(timebase_ns);
  drain(int'(stress_drain_bound_ns));
  stress_drain_ns = longint'(timebase_ns) - start_ns;
  $display("drain: %0d ns from the drain table, bound %0d ns", stress_drain_ns,
           stress_drain_bound_ns);
endtask

// CHECKS AFTER THE DRAIN
task automatic stress_schedule_checks();
  /*verilator no_inline_task*/
  logic [31:0] v;
  int low;
  int high;
  int violations;
  int rewound;
  final_checks();
  read_reg(RegCommits, v);
  $display("commits applied: %0d (model %0d)", v, model.commits);
  check(v == model.commits, $sformatf("COMMITS %0d, expected %0d", v, model.commits));
  sched_check_rewound(rewound);
  sched_starved_bounds(low, high);
  read_reg(RegStarved, v);
  $display("VOQ moves to the packet path: %0d (expected %0d to %0d)", v, low, high);
  check(v >= low && v <= high, $sformatf("STARVED %0d outside %0d to %0d", v, low, high));
  $display("frames in progress at D: %0d, %0d truncated, truncating beat at most %0d cycles %s",
           htm_tb_sink_pkg::rule_frames, htm_tb_sink_pkg::rule_truncated,
           htm_tb_sink_pkg::rule_late_max, "after D");
  sched_print_apb_waits();
  violations = sched_handback_violations();
  $display("packet-path frames started inside a handback lead: %0d (target 0)", violations);
  check(violations == 0, $sformatf(
        "%0d packet-path frames start inside the handback lead", violations));
endtask

// TRACE OF +stress_watch
// Commits, slot entries with the frames of their rows, and uplink frames that started without
// fitting their window
task automatic stress_trace();
  /*verilator no_inline_task*/
  int row;
  int index;
  longint start_ns;
  longint end_ns;
  int row_ids[$];
  frame_t f;
  window_t w;
  if (stress_watch < 0) return;
  foreach (u_optical.commit_write_cycles[i])
    $display("watch: COMMIT written in cycle %0d (%0d ns)", u_optical.commit_write_cycles[i],
             cycle_to_ns(u_optical.commit_write_cycles[i]));
  foreach (u_optical.commit_boundaries[i])
    $display("watch: commit applied at %0d ns", u_optical.commit_boundaries[i]);

  // slot entries and the frames of their rows that were waiting
  foreach (u_optical.slot_entries[i]) begin
    row = u_optical.slot_entries[i].row;
    start_ns = u_optical.slot_entries[i].start_ns;
    end_ns = u_optical.slot_entries[i].end_ns;
    index = u_optical.slot_entries[i].window;
    $display("watch: uplink %0d serves row %0d from %0d to %0d ns, window %0d",
             u_optical.slot_entries[i].uplink, row, start_ns, end_ns, index);
    if (index >= 0)
      $display("watch: window %0d opened in cycle %0d, down in cycle %0d, deadline %0d ns", index,
               model.windows[index].open_cycle, model.windows[index].down_cycle,
               model.windows[index].deadline_ns);
    if (model.frames_of_row.exists(row)) row_ids = model.frames_of_row[row];
    else row_ids.delete();
    foreach (row_ids[k]) begin
      f = model.frames[row_ids[k]];
      if (!model.counted(f.id) || f.arrive_last_ns >= end_ns) continue;
      if (f.departures > 0 && f.leave_first_ns < start_ns) continue;
      $display("watch:   frame %0d class %0d arrived %0d ns, left on %0d at %0d ns, window %0d",
               f.id, f.cls, f.arrive_last_ns, f.out, f.leave_first_ns, f.window);
    end
  end

  // uplink frames that started without fitting
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (f.departures == 0 || f.window < 0) continue;
    w = model.windows[f.window];
    if (f.leave_first_ns + model.frame_wire_ns(f.len) <= w.deadline_ns) continue;
    $display(
        "watch: frame %0d len %0d taken in cycle %0d (%0d ns), last %0d, window %0d uplink %0d slot %0d of %0d..%0d ns deadline %0d, opened cycle %0d, down %0d, deadline cycle %0d",
        i, f.len, f.leave_first_cycle, f.leave_first_ns, f.leave_last_cycle, f.window, w.uplink,
        w.slot, w.slot_start_ns, w.slot_end_ns, w.deadline_ns, w.open_cycle, w.down_cycle,
        w.deadline_cycle);
    $display("watch: frame %0d arrived in cycles %0d..%0d, port %0d class %0d", i,
             f.arrive_first_cycle, f.arrive_last_cycle, f.port, f.cls);
  end
endtask

task automatic stress_final_checks();
  /*verilator no_inline_task*/
  logic [31:0] v;
  int sent[fate_e];
  int lengths[3];
  int lossless;
  int packet;
  stress_schedule_checks();
  rate_report_nobuf();
  check(rate_tready_low == 0, $sformatf("s_axis_tready low in %0d cycles", rate_tready_low));

  // a stimulus discard is counted under its own reason or under an earlier one
  for (int p = 0; p < NUM_PORTS; p++) begin
    sent.delete();
    foreach (model.frames[i])
      if (model.frames[i].port == p && model.counted(i)) begin
        if (!sent.exists(model.frames[i].fate)) sent[model.frames[i].fate] = 0;
        sent[model.frames[i].fate]++;
      end
    for (int r = 0; r < 3; r++) begin
      read_reg(16'(RegPortCounters + 16'h40 * p + 16'h0C + 4 * r), v);
      case (r)
        0: check(v <= (sent.exists(FATE_DROP_ERROR) ? sent[FATE_DROP_ERROR] : 0), $sformatf(
                 "port %0d DROP_ERROR %0d over the errored frames", p, v));
        1: check(v <= (sent.exists(FATE_DROP_RUNT) ? sent[FATE_DROP_RUNT] : 0), $sformatf(
                 "port %0d DROP_RUNT %0d over the runts", p, v));
        default: check(v <= (sent.exists(FATE_DROP_OVERSIZE) ? sent[FATE_DROP_OVERSIZE] : 0),
                       $sformatf("port %0d DROP_OVERSIZE %0d over the oversize frames", p, v));
      endcase
    end
  end
  expect_reg(RegErrStatus, 0, 32'h4, "ERR_STATUS.HEADROOM at the end");

  stress_trace();

  lengths = '{0, 0, 0};
  lossless = 0;
  packet = 0;
  foreach (model.frames[i]) begin
    if (model.frames[i].departures == 0 || !model.counted(i)) continue;
    if (model.frames[i].len == MinFrame) lengths[0]++;
    if (model.frames[i].len == MinFrame + 1) lengths[1]++;
    if (model.frames[i].len == MaxFrame) lengths[2]++;
    if (model.lossless[model.frames[i].cls]) lossless++;
    if (model.frames[i].out == NUM_PORTS) packet++;
  end
  $display(
      "stress: %0d phases, %0d schedule commits, %0d remap commits, %0d stops, %0d resets, %0d register reads",
      stress_phases, stress_schedule_commits, stress_remap_commits, stress_stops, stress_resets,
      stress_reads);
  $display(
      "stress: %0d frames left (%0d of 64 bytes, %0d of 65, %0d of %0d, %0d lossless, %0d on the packet path, %0d truncated)",
      sb.tx_frames.sum(), lengths[0], lengths[1], lengths[2], MaxFrame, lossless, packet,
      sb.truncated.sum());
  check(sb.tx_frames.sum() > 0, "no frame left the block");
endtask

// THE TEST
// Phases of random length, each with its own lengths, rows, classes, loads, error mix, sink
// patterns and circuit faults, and at most one table commit. One variant resets the block in
// the middle of traffic with the ports still sending, then runs a full second part.
task automatic test_stress(input bit with_reset);
  /*verilator no_inline_task*/
  logic [31:0] v;
  stress_rng = new(seed * 64 + 62);
  if (!$value$plusargs("stress_watch=%h", stress_watch)) stress_watch = -1;
  if (!$value$plusargs("stress_short_pct=%d", stress_short_pct)) stress_short_pct = 10;
  check_drain_start = 0;
  check_utilization = 0;
  traffic.allow_dest_error = (NUM_DESTS < (1 << DEST_W));
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none
  stress_setup();
  stress_start_poll();

  if (with_reset) begin
    stress_traffic(stress_rng.range(traffic_ns / 3, traffic_ns * 2 / 3));
    stress_stop_poll();
    apply_reset(stress_rng.range(1, 6));
    stress_resets++;
    wait_reset_exit();
    read_reg(RegFreeCells, v);
    check(v == NUM_CELLS, $sformatf("FREE_CELLS %0d right after reset", v));
    expect_reg(RegStatus, 0, 32'h3F01, "STATUS after reset");
    expect_reg(RegNumSlotsAct, 0, 32'h7F, "NUM_SLOTS_ACT after reset");
    stress_setup();
    stress_start_poll();
  end

  stress_traffic(traffic_ns);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  stress_stop_poll();
  stress_drain();
  stress_final_checks();
endtask

task automatic tests_stress(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "stress": test_stress(0);
    "stress_reset": test_stress(1);
    default: found = 1'b0;
  endcase
endtask
