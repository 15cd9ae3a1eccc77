// Optical controller model: programs the slot table and raises circuit events from its own copy.
module htm_tb_optical #(
    parameter int NUM_PORTS = 8,
    parameter int NUM_DESTS = 64
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire [63:0] cycle,
    output logic [NUM_PORTS-1:0] circuit_ready,
    output logic [NUM_PORTS-1:0] circuit_down
);
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;

  localparam int MaxSlots = 64;
  localparam int MinCommitLead = 64;  // floor of the commit lead, ns
  localparam int MinDuration = 1024;
  localparam int MinPreselect = 32;
  localparam int HandbackMargin = 32;  // a commit also waits for the handback lead plus this
  localparam int StartLead = 128;  // a schedule starts at EPOCH only this far after the commit
  localparam int RegEpochLoAct = 16'h0060;
  localparam int RegEpochHiAct = 16'h0064;
  localparam int RegEpochLo = 16'h0020;
  localparam int RegEpochHi = 16'h0024;
  localparam int RegGuard = 16'h0028;
  localparam int RegNumSlots = 16'h002C;
  localparam int RegCommit = 16'h0010;
  localparam int RegPreselect = 16'h0038;
  localparam int RegRemap = 16'h0800;
  localparam int RegSlot = 16'h4000;
  localparam int CommitSchedule = 1;
  localparam int CommitRemap = 2;

  // CIRCUIT TIMING SETTINGS
  int gap_min_ns = 40;
  int gap_max_ns = 200;
  int down_pct = 0;  // slots whose circuit is lost early
  int same_cycle_pct = 0;  // ready and down together
  int repeat_ready_pct = 0;  // a second ready after a loss, to be ignored
  int loss_min_ns = 20;  // early loss this long after ready, at least
  int loss_max_ns = -1;  // and at most; -1 for the rest of the slot
  int mid_frame_pct = 0;  // slots whose circuit is lost in the middle of a frame
  int mid_frame_uplinks = -1;  // mask of the uplinks this applies to
  int mid_frame_beats = 3;  // beats of that frame transferred before the loss
  int stray_down_pct = 0;  // a down before the ready, which closes nothing
  int skip_ready_slot = -1;  // slot of the table whose entries get no circuit_ready
  int skip_ready_uplinks = 0;  // mask of the uplinks this applies to
  int first_beat_down_uplinks = 0;  // mask: down in the cycle the sink takes a held first beat
  longint first_beat_down_cycle[NUM_PORTS];

  // SHADOW AND ACTIVE TABLES
  int shadow_slots;
  longint shadow_duration[MaxSlots];
  int shadow_entry[MaxSlots][NUM_PORTS];  // -1 for an invalid entry
  longint shadow_epoch;
  longint shadow_guard;
  int shadow_remap[NUM_DESTS];
  int active_slots;
  longint active_duration[MaxSlots];
  int active_entry[MaxSlots][NUM_PORTS];
  longint active_guard;
  int active_remap[NUM_DESTS];
  int preselect_ns;

  // SLOT STATE
  bit running;
  bit start_pending;
  longint start_ns;
  bit schedule_pending;
  bit remap_pending;
  longint commit_write_ns;
  longint start_decided_ns;  // last COMMIT write that decided the rows of a start from rest
  longint last_load_cycle;
  int slot;
  longint slot_count;
  longint slot_start;
  longint slot_end;
  longint deadline;
  longint ready_ns[NUM_PORTS];
  longint down_ns[NUM_PORTS];
  longint repeat_ns[NUM_PORTS];
  bit ready_together[NUM_PORTS];
  bit winner[NUM_PORTS];
  int window_of[NUM_PORTS];
  longint slots_seen;
  bit cut_mid_frame[NUM_PORTS];
  int beats_in_frame[NUM_PORTS];
  longint stray_down_ns[NUM_PORTS];
  htm_tb_rng rng;

  // EVERY SLOT ENTRY, OPENED OR NOT
  typedef struct {
    int uplink;
    int row;
    longint start_ns;
    longint end_ns;
    int window;  // -1 while not opened
  } slot_entry_t;
  slot_entry_t slot_entries[$];
  int entry_of[NUM_PORTS];
  longint commit_boundaries[$];  // boundaries at which a commit was applied
  longint commit_boundary_cycles[$];
  longint commit_write_cycles[$];  // completion of each COMMIT write

  initial rng = null;

  // TABLE RESET
  function automatic void clear_tables();
    shadow_slots = 0;
    active_slots = 0;
    shadow_epoch = 0;
    shadow_guard = 100;
    active_guard = 100;
    preselect_ns = 256;
    for (int s = 0; s < MaxSlots; s++) begin
      shadow_duration[s] = 0;
      active_duration[s] = 0;
      for (int u = 0; u < NUM_PORTS; u++) begin
        shadow_entry[s][u] = -1;
        active_entry[s][u] = -1;
      end
    end
    for (int d = 0; d < NUM_DESTS; d++) begin
      shadow_remap[d] = d;
      active_remap[d] = d;
    end
    running = 0;
    start_pending = 0;
    schedule_pending = 0;
    remap_pending = 0;
    for (int u = 0; u < NUM_PORTS; u++) begin
      ready_ns[u] = -1;
      down_ns[u] = -1;
      repeat_ns[u] = -1;
      window_of[u] = -1;
      winner[u] = 0;
      entry_of[u] = -1;
      cut_mid_frame[u] = 0;
      beats_in_frame[u] = 0;
      stray_down_ns[u] = -1;
      first_beat_down_cycle[u] = -1;
    end
    slot_entries.delete();
    commit_boundaries.delete();
    commit_boundary_cycles.delete();
    commit_write_cycles.delete();
    last_load_cycle = -1;
    start_decided_ns = -1;
  endfunction

  initial clear_tables();

  // PROGRAMMING OVER APB
  task automatic program_slot(input int s, input longint duration, input int entries[NUM_PORTS]);
    tb_htm_top.u_apb.write_ok(16'(RegSlot + 16'h80 * s), 32'(duration));
    shadow_duration[s] = duration;
    for (int u = 0; u < NUM_PORTS; u++) begin
      tb_htm_top.u_apb.write_ok(16'(RegSlot + 16'h80 * s + 4 + 4 * u),
                                (entries[u] < 0) ? 32'h0 : (32'h8000_0000 | entries[u]));
      shadow_entry[s][u] = entries[u];
    end
  endtask

  task automatic program_schedule(input int slots, input longint epoch, input longint guard);
    tb_htm_top.u_apb.write_ok(16'(RegNumSlots), 32'(slots));
    tb_htm_top.u_apb.write_ok(16'(RegEpochLo), epoch[31:0]);
    tb_htm_top.u_apb.write_ok(16'(RegEpochHi), epoch[63:32]);
    tb_htm_top.u_apb.write_ok(16'(RegGuard), 32'(guard));
    shadow_slots = slots;
    shadow_epoch = epoch;
    shadow_guard = guard;
  endtask

  task automatic program_remap(input int dest, input int row);
    tb_htm_top.u_apb.write_ok(16'(RegRemap + 4 * dest), 32'(row));
    shadow_remap[dest] = row;
  endtask

  task automatic program_preselect(input int ns);
    tb_htm_top.u_apb.write_ok(16'(RegPreselect), 32'(ns));
    preselect_ns = (ns < MinPreselect) ? MinPreselect : ns;
  endtask

  // Lead of a commit on a running schedule
  function automatic longint commit_lead_ns();
    longint handback_lead;
    handback_lead = longint'(model.handback_ns) + HandbackMargin;
    if (handback_lead < preselect_ns) handback_lead = preselect_ns;
    return (handback_lead < MinCommitLead) ? MinCommitLead : handback_lead;
  endfunction

  // COMMITS counts the cycles in which any active table is loaded, so loads of one cycle count once
  function automatic void count_load(input longint load_cycle);
    if (load_cycle == last_load_cycle) return;
    model.commits++;
    last_load_cycle = load_cycle;
  endfunction

  // Times are taken from the cycle in which the write completed, after any wait states. With no
  // schedule running, remap and threshold commits and a schedule of zero slots load in the next
  // cycle, and a schedule of one or more slots loads at the start of its slot 0.
  task automatic commit(input int mask);
    commit_to(16'(RegCommit), mask);
  endtask

  // The same through any address that decodes to COMMIT
  task automatic commit_to(input logic [15:0] addr, input int mask);
    bit err;
    longint now_ns;
    longint load_cycle;
    tb_htm_top.u_apb.write(addr, 32'(mask), err);
    check(!err, $sformatf("COMMIT write %0h refused", mask));
    now_ns = cycle_to_ns(tb_htm_top.u_apb.done_cycle);
    load_cycle = tb_htm_top.u_apb.done_cycle + 1;
    commit_write_cycles.push_back(tb_htm_top.u_apb.done_cycle);
    if (!running && (mask & ~CommitSchedule) != 0) count_load(load_cycle);
    if (mask & CommitRemap) begin
      if (!running) apply_remap();
      else remap_pending = 1;
      if (start_pending) start_decided_ns = now_ns;
    end
    if (mask & CommitSchedule) begin
      // a stop before slot 0 cancels the start
      if (start_pending && shadow_slots == 0) begin
        apply_schedule();
        start_pending = 0;
        count_load(load_cycle);
      end else if (!running && !start_pending) begin
        apply_schedule();
        start_decided_ns = now_ns;
        tb_htm_top.u_apb.note_copy(tb_htm_top.u_apb.done_cycle);
        if (active_slots == 0) count_load(load_cycle);
        else if (shadow_epoch >= now_ns + StartLead) begin
          start_pending = 1;
          start_ns = shadow_epoch;
        end else begin
          late_start(now_ns);
        end
      end else begin
        schedule_pending = 1;
      end
    end
    commit_write_ns = now_ns;
  endtask

  // An epoch too close or past: the block starts within StartLead and reports the start.
  task automatic late_start(input longint write_ns);
    logic [31:0] low;
    logic [31:0] high;
    longint actual;
    while (cycle_to_ns(longint'(cycle)) < write_ns + StartLead + 16) @(posedge clk);
    tb_htm_top.u_apb.read_ok(16'(RegEpochLoAct), low);
    tb_htm_top.u_apb.read_ok(16'(RegEpochHiAct), high);
    actual = {high, low};
    check(actual >= write_ns - 8 && actual <= write_ns + StartLead, $sformatf(
          "schedule with a past epoch starts at %0d ns, commit written at %0d ns", actual, write_ns
          ));
    running = 1;
    slot = 0;
    slot_count = 0;
    tb_htm_top.u_apb.note_copy((actual * 12 + 24) / 25);
    count_load((actual * 12 + 24) / 25);
    begin_slot(actual, start_decided_ns);
  endtask

  function automatic void apply_remap();
    for (int d = 0; d < NUM_DESTS; d++) active_remap[d] = shadow_remap[d];
    remap_pending = 0;
  endfunction

  function automatic void apply_schedule();
    active_slots = shadow_slots;
    active_guard = shadow_guard;
    for (int s = 0; s < MaxSlots; s++) begin
      active_duration[s] = shadow_duration[s];
      for (int u = 0; u < NUM_PORTS; u++) active_entry[s][u] = shadow_entry[s][u];
    end
    schedule_pending = 0;
  endfunction

  // SLOT START
  // decided_ns is the COMMIT write of a table that starts here from rest, -1 elsewhere
  function automatic void begin_slot(longint start, longint decided_ns);
    longint duration;
    int row;
    bit taken[int];
    slot_start = start;
    duration   = active_duration[slot];
    if (duration < MinDuration) duration = MinDuration;
    slot_end = start + duration;
    deadline = slot_end - active_guard;
    slot_count++;
    for (int u = 0; u < NUM_PORTS; u++) begin
      window_of[u] = -1;
      entry_of[u]  = -1;
      model.close_uplink(u);
      winner[u] = 0;
      ready_ns[u] = -1;
      down_ns[u] = -1;
      repeat_ns[u] = -1;
      stray_down_ns[u] = -1;
      ready_together[u] = 0;
      cut_mid_frame[u] = 0;
      // an entry whose destination is at or above NUM_DESTS is not valid
      if (active_entry[slot][u] < 0 || active_entry[slot][u] >= NUM_DESTS) continue;
      row = active_remap[active_entry[slot][u]];
      if (taken.exists(row)) begin
        model.dup_rows++;
      end else begin
        taken[row] = 1;
        winner[u]  = 1;
        model.add_served(start, row, decided_ns);
        slot_entries.push_back('{uplink: u, row: row, start_ns: start, end_ns: slot_end,
                               window: -1});
        entry_of[u] = slot_entries.size() - 1;
      end
      ready_ns[u] = start + rng.range(gap_min_ns, gap_max_ns);
      // the new settings draw nothing while off, so older seeds keep their stimulus
      if (stray_down_pct > 0 && ready_ns[u] > start + 8 && rng.percent(stray_down_pct))
        stray_down_ns[u] = start + rng.range(0, int'(ready_ns[u] - start) - 8);
      if (rng.percent(same_cycle_pct)) ready_together[u] = 1;
      else if (mid_frame_pct > 0 && mid_frame_uplinks[u] && rng.percent(mid_frame_pct))
        cut_mid_frame[u] = 1;
      else if (rng.percent(down_pct)) begin
        down_ns[u] = ready_ns[u] +
            rng.range(loss_min_ns, (loss_max_ns < 0) ? int'(duration) : loss_max_ns);
        if (rng.percent(repeat_ready_pct)) repeat_ns[u] = down_ns[u] + 20;
      end
      if (slot == skip_ready_slot && skip_ready_uplinks[u]) begin
        ready_ns[u] = -1;
        down_ns[u] = -1;
        repeat_ns[u] = -1;
        cut_mid_frame[u] = 0;
        ready_together[u] = 0;
      end
    end
  endfunction

  // PER CYCLE
  // Events are decided one edge ahead: everything below is for the cycle about to start.
  always @(posedge clk or negedge rst_n) begin
    longint  next_cycle;
    longint  next_ns;
    window_t w;
    if (!rst_n) begin
      circuit_ready <= '0;
      circuit_down  <= '0;
      clear_tables();
    end else begin
      if (rng == null) rng = new(traffic.seed * 64 + 40);
      next_cycle = longint'(cycle) + 1;
      next_ns = cycle_to_ns(next_cycle);
      circuit_ready <= '0;
      circuit_down  <= '0;

      // beats of the frame in progress on each uplink
      for (int u = 0; u < NUM_PORTS; u++)
      if (tb_htm_top.m_axis_tvalid[u] && tb_htm_top.m_axis_tready[u])
        beats_in_frame[u] = tb_htm_top.m_axis_tlast[u] ? 0 : beats_in_frame[u] + 1;

      // slot boundaries
      if (start_pending && next_ns >= start_ns) begin
        start_pending = 0;
        running = 1;
        slot = 0;
        slot_count = 0;
        tb_htm_top.u_apb.note_copy(next_cycle);
        count_load(next_cycle);
        begin_slot(start_ns, start_decided_ns);
      end else if (running && next_ns >= slot_end) begin
        if ((schedule_pending || remap_pending) && slot_end - commit_write_ns >= commit_lead_ns())
        begin
          if (remap_pending) apply_remap();
          if (schedule_pending) begin
            apply_schedule();
            slot = -1;
            tb_htm_top.u_apb.note_copy(next_cycle);
          end
          count_load(next_cycle);
          commit_boundaries.push_back(slot_end);
          commit_boundary_cycles.push_back(next_cycle);
        end
        if (active_slots == 0) begin
          running = 0;
          for (int u = 0; u < NUM_PORTS; u++) begin
            model.close_uplink(u);
            ready_ns[u]  = -1;
            down_ns[u]   = -1;
            repeat_ns[u] = -1;
          end
        end else begin
          slot = (slot + 1 >= active_slots) ? 0 : slot + 1;
          begin_slot(slot_end, -1);
        end
      end

      // circuit events
      if (running && run)
        for (int u = 0; u < NUM_PORTS; u++) begin
          if (ready_ns[u] >= 0 && next_ns >= ready_ns[u]) begin
            circuit_ready[u] <= 1'b1;
            ready_ns[u] = -1;
            if (ready_together[u]) begin
              circuit_down[u] <= 1'b1;
            end else if (winner[u] && next_ns < deadline) begin
              w = '{
                  uplink: u,
                  slot: slot,
                  slot_count: slot_count,
                  row: active_remap[active_entry[slot][u]],
                  slot_start_ns: slot_start,
                  slot_end_ns: slot_end,
                  deadline_ns: deadline,
                  open_cycle: next_cycle,
                  open_ns: next_ns,
                  down_cycle: -1,
                  deadline_cycle: -1,
                  first_beat_cycle: -1,
                  frames: 0,
                  truncated: 0,
                  carried_ns: 0,
                  last_end_ns: 0
              };
              window_of[u] = model.add_window(w);
              if (entry_of[u] >= 0) slot_entries[entry_of[u]].window = window_of[u];
            end
          end else if (cut_mid_frame[u] && window_of[u] >= 0 && ready_ns[u] < 0 &&
                       model.windows[window_of[u]].down_cycle < 0 &&
                       beats_in_frame[u] >= mid_frame_beats) begin
            // the beat count is of the edge that ends this cycle, so the loss lands mid-frame
            circuit_down[u] <= 1'b1;
            cut_mid_frame[u] = 0;
            model.windows[window_of[u]].down_cycle = next_cycle;
          end else if (first_beat_down_uplinks[u] && window_of[u] >= 0 && ready_ns[u] < 0 &&
                       model.windows[window_of[u]].down_cycle < 0 &&
                       tb_htm_top.m_axis_tvalid[u] && !tb_htm_top.m_axis_tready[u] &&
                       beats_in_frame[u] == 0) begin
            // a first beat is held this cycle and the sink takes it in the next, with the down
            circuit_down[u] <= 1'b1;
            first_beat_down_uplinks[u] = 1'b0;
            first_beat_down_cycle[u] = next_cycle;
            model.windows[window_of[u]].down_cycle = next_cycle;
          end else if (stray_down_ns[u] >= 0 && next_ns >= stray_down_ns[u]) begin
            circuit_down[u] <= 1'b1;
            stray_down_ns[u] = -1;
          end else if (down_ns[u] >= 0 && next_ns >= down_ns[u] && ready_ns[u] < 0) begin
            circuit_down[u] <= 1'b1;
            down_ns[u] = -1;
            if (window_of[u] >= 0 && model.windows[window_of[u]].down_cycle < 0)
              model.windows[window_of[u]].down_cycle = next_cycle;
          end else if (repeat_ns[u] >= 0 && next_ns >= repeat_ns[u] && down_ns[u] < 0) begin
            circuit_ready[u] <= 1'b1;
            repeat_ns[u] = -1;
          end
          if (window_of[u] >= 0 && next_ns >= deadline &&
              model.windows[window_of[u]].deadline_cycle < 0)
            model.windows[window_of[u]].deadline_cycle = next_cycle;
        end
    end
  end

  function automatic bit is_running();
    return running || start_pending;
  endfunction

endmodule
