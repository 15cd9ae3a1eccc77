package htm_tb_ref_pkg;
  import htm_tb_pkg::*;

  // An uplink window: from the circuit_ready that opened it to its close
  typedef struct {
    int uplink;
    int slot;
    longint slot_count;  // slots since the schedule started
    int row;
    longint slot_start_ns;
    longint slot_end_ns;
    longint deadline_ns;
    longint open_cycle;
    longint open_ns;
    longint down_cycle;  // -1 when no circuit_down
    longint deadline_cycle;  // -1 until timebase_ns reaches the deadline
    // measured on the output
    longint first_beat_cycle;
    int frames;
    int truncated;
    longint carried_ns;
    longint last_end_ns;
  } window_t;

  // A slot boundary and the rows served in that slot (for the handback rule)
  typedef struct {
    longint boundary_ns;
    int row;
    longint decided_ns;  // COMMIT write of a table started inside the handback lead, else -1
  } served_t;

  // Register reset values and access types
  typedef enum int {
    ACC_NONE,
    ACC_RW,
    ACC_RO,
    ACC_SH,
    ACC_W1C,
    ACC_W1S,
    ACC_CTRL
  } access_e;

  typedef struct {
    access_e access;
    int unsigned reset;
    int unsigned mask;  // bits the register defines
    string name;
  } reg_info_t;

  // A frame the MAC sends before any random one, whatever its XOFF
  typedef struct {
    int dest;
    int cls;
    int len;
  } directed_t;


  localparam int LogDelay = 384;  // write to refund of a stored cell of a discarded frame, cycles

  // A cell written to the buffer by an ingress port, and the frame it belongs to
  typedef struct {
    longint cycle;
    int port;
    int id;  // -1 when the data matches no frame of the port
    int index;  // cell of the frame
    int bank;
  } cell_write_t;

  // A refund at the admission: one lane of one cycle
  typedef struct {
    longint cycle;
    int lane;
    int port;
    int cls;
  } refund_t;

  // Outcomes the admission rules allow a frame, one bit each
  localparam int AdmAdmit = 1;
  localparam int AdmSop = 2;
  localparam int AdmMid = 4;
  localparam int AdmHeadroom = 8;
  localparam int AdmNobuf = 16;
  localparam int AdmDrops = AdmSop | AdmMid | AdmHeadroom | AdmNobuf;

  // Discard reasons of the replay, in the order of adm_drop_min
  localparam int AdmReasonSop = 0;
  localparam int AdmReasonMid = 1;
  localparam int AdmReasonHeadroom = 2;
  localparam int AdmReasonNobuf = 3;
  localparam int AdmReasons = 4;

  // One cell as it arrives, or the latest refund of a discarded frame
  typedef struct {
    longint cycle;
    int id;
    int index;
  } adm_event_t;

  // One admission count over time, as bounds
  typedef struct {
    longint cycle;
    int lo;
    int hi;
  } adm_sample_t;

  class htm_tb_ref_model;
    int num_ports;
    int num_dests;
    int num_cells;
    int num_banks;
    int dest_w;

    // FRAMES
    frame_t frames[$];
    int generation;
    longint count_start_cycle;  // counters count from here (reset or clear)
    int unsigned flow_seq[longint];
    int frames_of_row[int][$];

    // REGISTER STATE THE CHECKS NEED
    int time_per_byte;
    int wire_overhead;
    int handback_ns;
    longint starve_ns[NumClasses];
    bit lossless[NumClasses];
    int xoff_thr[NumClasses];
    int xon_thr[NumClasses];
    int headroom[NumClasses];
    int alpha[NumClasses];
    int pause_quanta[NumClasses];
    int shared_floor;
    int min_shared;
    int lossy_floor;  // cells of every bank that lossy cells never take

    // CELL LOG RECORD
    int log_delay = LogDelay;
    int log_lane_base;  // refund lane of the log of port 0
    cell_write_t log_writes[$];
    refund_t log_refunds[$];

    // BANK OCCUPANCY, from the same boundary
    longint bank_takes[][$];  // write cycles of each bank
    longint bank_gives[][$];  // cycles a cell of each bank went back towards its free list
    int write_bank[longint];  // bank of the write of a port in a cycle
    longint rotation_origin = -1;  // cycle in which the pair rotation counter is 0

    // SCHEDULE AS THE OPTICAL CONTROLLER SAW IT
    window_t windows[$];
    int open_window[];
    served_t served[$];
    int commits;
    int dup_rows;

    function new(int ports, int dests, int cells, int banks);
      num_ports = ports;
      num_dests = dests;
      num_cells = cells;
      num_banks = banks;
      dest_w = ($clog2(dests) > 6) ? $clog2(dests) : 6;
      open_window = new[ports];
      log_lane_base = ports + 1;
      bank_takes = new[banks];
      bank_gives = new[banks];
      reset();
    endfunction

    // Reset: everything the block held is gone, registers return to their reset values.
    function void reset();
      generation++;
      count_start_cycle = 0;
      time_per_byte = 5243;
      wire_overhead = 20;
      handback_ns = 1024;
      for (int c = 0; c < NumClasses; c++) begin
        starve_ns[c] = 0;
        lossless[c] = (c == 3 || c == 4);
        xoff_thr[c] = num_cells / 32;
        xon_thr[c] = (num_cells / 32) * 3 / 4;
        headroom[c] = (num_cells / (4 * num_ports) < 480) ? num_cells / (4 * num_ports) : 480;
        pause_quanta[c] = 16'hFFFF;
        alpha[c] = 4;
      end
      shared_floor = num_cells / 128;
      min_shared   = num_cells / 32;
      lossy_floor  = 2 * num_ports * headroom[3] / num_banks;
      directed.delete();
      foreach (open_window[u]) open_window[u] = -1;
      windows.delete();
      served.delete();
      commits  = 0;
      dup_rows = 0;
      log_clear();
    endfunction

    function longint flow_key(int port, int dest, int cls);
      return (longint'(port) << 32) | (longint'(dest) << 8) | longint'(cls);
    endfunction

    // ORDER WITHIN A VOQ
    // Whether frame a may leave before frame b of the same VOQ. A flow keeps its arrival order,
    // and the order between frames of two ports is free.
    function bit order_allows(int unsigned a, int unsigned b);
      if (frames[a].port != frames[b].port) return 1;
      return frames[a].arrive_last_cycle <= frames[b].arrive_last_cycle;
    endfunction

    // INGRESS
    function int unsigned new_frame(int port, int dest, int cls, int len, bit err);
      frame_t f;
      longint key;
      key = flow_key(port, dest, cls);
      if (!flow_seq.exists(key)) flow_seq[key] = 0;
      f = '{
          id: frames.size(),
          port: port,
          dest: dest,
          cls: cls,
          seq: flow_seq[key],
          len: len,
          err: err,
          fate: FATE_PENDING,
          arrive_first_cycle: -1,
          arrive_last_cycle: -1,
          arrive_last_ns: -1,
          generation: generation,
          departures: 0,
          out: -1,
          truncated: 0,
          leave_first_cycle: -1,
          leave_first_ns: -1,
          leave_last_cycle: -1,
          leave_last_ns: -1,
          window: -1
      };
      flow_seq[key]++;
      frames.push_back(f);
      return f.id;
    endfunction

    function void frame_started(int unsigned id, longint cycle);
      frames[id].arrive_first_cycle = cycle;
      frames[id].generation = generation;
    endfunction

    // The discard reasons that the stimulus decides, in the order they occur in a frame
    function void frame_arrived(int unsigned id, longint cycle, longint ns);
      frame_t f;
      f = frames[id];
      f.arrive_last_cycle = cycle;
      f.arrive_last_ns = ns;
      if (f.generation != generation) f.fate = FATE_ABORTED;
      else if (f.dest >= num_dests) f.fate = FATE_DROP_DEST;
      else if (f.len > MaxFrame) f.fate = FATE_DROP_OVERSIZE;
      else if (f.err) f.fate = FATE_DROP_ERROR;
      else if (f.len < MinFrame) f.fate = FATE_DROP_RUNT;
      else f.fate = FATE_ELIGIBLE;
      frames[id] = f;
      if (f.fate == FATE_ELIGIBLE) frames_of_row[f.dest].push_back(int'(id));
    endfunction

    function void frame_aborted(int unsigned id);
      frames[id].fate = FATE_ABORTED;
    endfunction

    // SCHEDULE EVENTS
    function int add_window(window_t w);
      windows.push_back(w);
      open_window[w.uplink] = windows.size() - 1;
      return windows.size() - 1;
    endfunction

    function void close_uplink(int uplink);
      open_window[uplink] = -1;
    endfunction

    function void add_served(longint boundary_ns, int row, longint decided_ns);
      served.push_back('{boundary_ns: boundary_ns, row: row, decided_ns: decided_ns});
    endfunction

    // The packet path holds back a served row from HANDBACK_NS before the boundary, or from
    // the cycle after the COMMIT write where the table was committed later than that.
    function longint handback_start_ns(int k);
      longint start;
      start = served[k].boundary_ns - handback_ns;
      if (served[k].decided_ns >= 0 && served[k].decided_ns + 1 > start)
        start = served[k].decided_ns + 1;
      return start;
    endfunction

    // WIRE TIME WITH THE PROGRAMMED RATE
    function longint frame_wire_ns(int len);
      return wire_ns(len, wire_overhead, time_per_byte);
    endfunction

    // Whether a frame counts toward the counters of this run
    function bit counted(int unsigned id);
      return frames[id].generation == generation &&
          frames[id].arrive_last_cycle >= count_start_cycle;
    endfunction

    // REGISTER MAP FROM THE SPECIFICATION
    function reg_info_t reg_info(int unsigned addr);
      reg_info_t r;
      int unsigned base;
      int unsigned offset;
      int index;
      int cells_log2;
      r = '{access : ACC_NONE, reset: 0, mask: 32'hFFFF_FFFF, name: ""};
      cells_log2 = $clog2(num_cells);
      addr = addr & 32'hFFFC;

      // global
      case (addr)
        16'h0000: r = '{ACC_RO, 32'h48544D31, 32'hFFFF_FFFF, "ID"};
        16'h0004:
        r = '{
            ACC_RO,
            (num_ports & 32'h1F) | ((num_dests - 1) << 8) | (cells_log2 << 16) | (num_banks << 20),
            32'h03FF_FF1F,
            "CONFIG"
        };
        16'h0008: r = '{ACC_CTRL, 0, 32'h1, "CTRL"};
        16'h000C: r = '{ACC_RO, 0, 32'h3F01, "STATUS"};
        16'h0010: r = '{ACC_W1S, 0, 32'h7, "COMMIT"};
        16'h0014: r = '{ACC_W1C, 0, 32'hF, "ERR_STATUS"};
        16'h0018: r = '{ACC_RW, 0, 32'hF, "ERR_ENABLE"};
        16'h001C: r = '{ACC_RO, num_cells, 32'hFFFF_FFFF, "FREE_CELLS"};
        16'h0020: r = '{ACC_SH, 0, 32'hFFFF_FFFF, "EPOCH_LO"};
        16'h0024: r = '{ACC_SH, 0, 32'hFFFF_FFFF, "EPOCH_HI"};
        16'h0028: r = '{ACC_SH, 100, 32'hFFFF_FFFF, "GUARD_NS"};
        16'h002C: r = '{ACC_SH, 0, 32'h7F, "NUM_SLOTS"};
        16'h0030: r = '{ACC_RW, 5243, 32'hFF_FFFF, "TIME_PER_BYTE"};
        16'h0034: r = '{ACC_RW, 20, 32'hFF, "WIRE_OVERHEAD"};
        16'h0038: r = '{ACC_RW, 256, 32'hFFFF, "PRESELECT_NS"};
        16'h003C: r = '{ACC_RW, 1024, 32'hFFFF, "HANDBACK_NS"};
        16'h0040: r = '{ACC_SH, num_cells / 128, 32'hFFFF, "SHARED_FLOOR"};
        16'h0044: r = '{ACC_SH, num_cells / 32, 32'hFFFF, "MIN_SHARED"};
        16'h0048: r = '{ACC_RW, 2 * num_ports * headroom[3] / num_banks, 32'hFFFF, "LOSSY_FLOOR"};
        16'h0060: r = '{ACC_RO, 0, 32'hFFFF_FFFF, "EPOCH_LO_ACT"};
        16'h0064: r = '{ACC_RO, 0, 32'hFFFF_FFFF, "EPOCH_HI_ACT"};
        16'h0068: r = '{ACC_RO, 100, 32'hFFFF_FFFF, "GUARD_NS_ACT"};
        16'h006C: r = '{ACC_RO, 0, 32'h7F, "NUM_SLOTS_ACT"};
        16'h0070: r = '{ACC_RO, num_cells / 128, 32'hFFFF, "SHARED_FLOOR_ACT"};
        16'h0074: r = '{ACC_RO, num_cells / 32, 32'hFFFF, "MIN_SHARED_ACT"};
        16'h1C00: r = '{ACC_RO, 0, 32'hFFFF_FFFF, "COMMITS"};
        16'h1C04: r = '{ACC_RO, 0, 32'hFFFF_FFFF, "DUP_ROW"};
        16'h1C08: r = '{ACC_RO, 0, 32'hFFFF_FFFF, "STARVED"};
        default: ;
      endcase
      if (r.access != ACC_NONE) return r;

      // per class
      if (addr >= 16'h0100 && addr < 16'h0400) begin
        base   = addr & 32'hFF00;
        index  = (addr >> 5) & 7;
        offset = addr & 32'h1F;
        if (base == 16'h0100) begin
          case (offset)
            0: r = '{ACC_RW, index, 32'h7, $sformatf("PRIO[%0d]", index)};
            4: r = '{ACC_RW, 9216, 32'hFFFF, $sformatf("WDRR_QUANTUM[%0d]", index)};
            8: r = '{ACC_RW, 0, 32'hFFFF_FFFF, $sformatf("STARVE_NS[%0d]", index)};
            12: r = '{ACC_RW, 16'hFFFF, 32'hFFFF, $sformatf("PAUSE_QUANTA[%0d]", index)};
            default: ;
          endcase
        end else begin
          case (offset)
            16: r = '{ACC_SH, (index == 3 || index == 4), 32'h1, "LOSSLESS"};
            20: r = '{ACC_SH, num_cells / 32, 32'hFFFF, "XOFF_THR"};
            24: r = '{ACC_SH, (num_cells / 32) * 3 / 4, 32'hFFFF, "XON_THR"};
            28: r = '{ACC_SH, (headroom[index] << 16) | 4, 32'hFFFF_000F, "ALPHA_HEADROOM"};
            default: ;
          endcase
          if (r.access != ACC_NONE) begin
            r.name = $sformatf("%s%s[%0d]", r.name, (base == 16'h0300) ? "_ACT" : "", index);
            if (base == 16'h0300) r.access = ACC_RO;
          end
        end
        return r;
      end

      // remap
      if (addr >= 16'h0800 && addr < 16'h0800 + 4 * num_dests) begin
        index = (addr - 16'h0800) >> 2;
        return '{ACC_SH, index, num_dests - 1, $sformatf("REMAP[%0d]", index)};
      end
      if (addr >= 16'h0A00 && addr < 16'h0A00 + 4 * num_dests) begin
        index = (addr - 16'h0A00) >> 2;
        return '{ACC_RO, index, num_dests - 1, $sformatf("REMAP_ACT[%0d]", index)};
      end

      // schedule
      if (addr >= 16'h4000 && addr < 16'h8000) begin
        index  = (addr >> 7) & 63;
        offset = addr & 32'h7F;
        if (offset == 0) r = '{ACC_SH, 0, 32'hFFFF_FFFF, $sformatf("DURATION_NS[%0d]", index)};
        else if (offset <= 4 * num_ports)
          r = '{
              ACC_SH,
              0,
              32'h8000_0000 | ((1 << dest_w) - 1),
              $sformatf("ENTRY[%0d][%0d]", index, offset / 4 - 1)
          };
        if (r.access != ACC_NONE && addr >= 16'h6000) begin
          r.access = ACC_RO;
          r.name   = {r.name, "_ACT"};
        end
        return r;
      end

      // ingress counters
      if (addr >= 16'h1000 && addr < 16'h1000 + 16'h40 * num_ports) begin
        offset = addr & 32'h3F;
        if (offset <= 16'h2C) r = '{ACC_RO, 0, 32'hFFFF_FFFF, "PORT_COUNTER"};
        return r;
      end

      // output counters
      if (addr >= 16'h1800 && addr < 16'h1800 + 16'h20 * (num_ports + 1)) begin
        offset = addr & 32'h1F;
        if (offset <= 16'h10) r = '{ACC_RO, 0, 32'hFFFF_FFFF, "OUTPUT_COUNTER"};
        return r;
      end
      return r;
    endfunction


    // ADMISSION
    // The status the block decides on lags its charges by a few cycles and the spec gives no
    // number, so a decision may see any state of the last AdmWindow cycles. A discarded frame
    // may hold its cells until one log delay after AdmRefundLag cycles past its last beat.
    localparam int AdmWindow = 16;
    localparam int AdmRefundLag = 64;

    // A lossy cell is refused at the floor when both banks of its owned pair hold at most
    // LOSSY_FLOOR + 3 free cells in its decision cycle, which lies within AdmFloorEarly cycles
    // before and AdmFloorLate after the beat that completes it. The free count of a bank is
    // taken low: a write counts AdmTakeLead cycles early and a cell going back AdmGiveLag late.
    localparam int AdmFloorEarly = 2;
    localparam int AdmFloorLate = 8;
    localparam int AdmTakeLead = 4;
    localparam int AdmGiveLag = 8;
    localparam int AdmFloorMargin = 3;

    directed_t directed[int][$];
    int adm_allowed[int];  // frame id to the outcome bits the rules allow
    int adm_drop_min[][AdmReasons];
    int adm_drop_max[][AdmReasons];
    int adm_frames;
    int adm_exact;
    int adm_errors;
    string adm_messages[$];
    adm_sample_t adm_hist[int][$];

    // replay state: bounds of the shared and headroom counts, and what each frame holds
    int rs_lo[][NumClasses];
    int rs_hi[][NumClasses];
    int rh_lo[][NumClasses];
    int rh_hi[][NumClasses];
    int rshared_lo;
    int rshared_hi;
    int rstored_lo;
    int rstored_hi;
    int cs_lo[int];
    int cs_hi[int];
    int ch_lo[int];
    int ch_hi[int];

    function void send_directed(int port, int dest, int cls, int len);
      directed[port].push_back('{dest: dest, cls: cls, len: len});
    endfunction

    // The queue is copied out and back because a pop through the associative index does not
    // build in Verilator.
    function directed_t take_directed(int port);
      directed_t queue[$];
      directed_t d;
      queue = directed[port];
      d = queue.pop_front();
      directed[port] = queue;
      return d;
    endfunction

    function bit directed_pending(int port);
      return directed.exists(port) && directed[port].size() > 0;
    endfunction

    // Cells left to the shared pool by the reservations
    function int shared_pool();
      int reserved;
      reserved = 0;
      for (int c = 0; c < NumClasses; c++) if (lossless[c]) reserved += num_ports * headroom[c];
      return (reserved >= num_cells) ? 0 : num_cells - reserved;
    endfunction

    // Free shared pool as admission sees it: empty below 4 cells a port
    function int effective_free(int shared);
      int free_pool;
      free_pool = shared_pool() - shared;
      if (free_pool < 4 * num_ports) return 0;
      return free_pool;
    endfunction

    function int raw_free(int shared);
      return (shared_pool() > shared) ? shared_pool() - shared : 0;
    endfunction

    function void adm_record(int key, longint cycle, int lo, int hi);
      adm_hist[key].push_back('{cycle: cycle, lo: lo, hi: hi});
    endfunction

    // Lowest and highest value of a count over the cycles a decision at this cycle may see
    function void adm_seen(int key, longint cycle, output int lo, output int hi);
      adm_sample_t queue[$];
      queue = adm_hist[key];
      while (queue.size() > 1 && queue[1].cycle <= cycle - AdmWindow) void'(queue.pop_front());
      adm_hist[key] = queue;
      lo = queue[0].lo;
      hi = queue[0].hi;
      foreach (queue[i]) begin
        if (queue[i].lo < lo) lo = queue[i].lo;
        if (queue[i].hi > hi) hi = queue[i].hi;
      end
    endfunction

    function void adm_error(string what);
      adm_errors++;
      if (adm_messages.size() < 8) adm_messages.push_back(what);
    endfunction

    // Replays the admission of every frame whose beats all fall in from..to, with nothing
    // leaving the block in that time and an empty buffer at its start. The fate of each frame
    // is taken from the outputs (a frame that never left was discarded). Every fate is checked
    // against the outcomes the rules allow, and the discard counters get their bounds.
    function void adm_replay(longint from_cycle, longint to_cycle);
      adm_event_t cells[$];
      adm_event_t refunds[$];
      frame_t f;
      int np;
      int key_s;
      int key_h;
      int key_shared;
      int key_stored;
      bit xoff_maybe[][NumClasses];
      bit xoff_sure[][NumClasses];
      int state[int];  // 0 holds its cells, 1 may have been discarded, 2 discarded
      int path_ok[int];
      int seen_s_lo, seen_s_hi, seen_h_lo, seen_h_hi;
      int seen_shared_lo, seen_shared_hi, seen_stored_lo, seen_stored_hi;
      int free_max, free_min, raw_max, raw_min;
      int p, c, k, id, bits, reasons;
      bit admit_ok, refuse_ok, nobuf_ok, shared_ok, shared_sure, head_ok, left;
      bit assert_maybe, assert_sure, release_maybe, release_sure;
      longint t;

      np = num_ports;
      rs_lo = new[np];
      rs_hi = new[np];
      rh_lo = new[np];
      rh_hi = new[np];
      xoff_maybe = new[np];
      xoff_sure = new[np];
      adm_drop_min = new[np];
      adm_drop_max = new[np];
      for (int q = 0; q < np; q++)
      for (int r = 0; r < NumClasses; r++) begin
        rs_lo[q][r] = 0;
        rs_hi[q][r] = 0;
        rh_lo[q][r] = 0;
        rh_hi[q][r] = 0;
        xoff_maybe[q][r] = 0;
        xoff_sure[q][r] = 0;
        if (r < AdmReasons) begin
          adm_drop_min[q][r] = 0;
          adm_drop_max[q][r] = 0;
        end
      end
      adm_allowed.delete();
      adm_hist.delete();
      adm_messages.delete();
      adm_frames = 0;
      adm_exact  = 0;
      adm_errors = 0;
      cs_lo.delete();
      cs_hi.delete();
      ch_lo.delete();
      ch_hi.delete();
      rshared_lo = 0;
      rshared_hi = 0;
      rstored_lo = 0;
      rstored_hi = 0;
      key_shared = 2 * np * NumClasses;
      key_stored = key_shared + 1;
      for (int key = 0; key <= key_stored; key++) adm_record(key, from_cycle - AdmWindow, 0, 0);

      // cells in arrival order: beats are back to back, a cell is written at its second beat
      foreach (frames[i]) begin
        f = frames[i];
        if (f.generation != generation || f.fate != FATE_ELIGIBLE) continue;
        if (f.arrive_first_cycle < from_cycle || f.arrive_last_cycle > to_cycle) continue;
        adm_frames++;
        state[i] = 0;
        path_ok[i] = 1;
        cs_lo[i] = 0;
        cs_hi[i] = 0;
        ch_lo[i] = 0;
        ch_hi[i] = 0;
        adm_allowed[i] = 0;
        for (int n = 0; n < cells_of(f.len); n++)
        cells.push_back('{
                        cycle:
                        f.arrive_first_cycle
                        + (
                        (2 * n + 1 < (f.len + 31) / 32) ? 2 * n + 1 : (f.len + 31) / 32 - 1
                        ),
                        id: i, index: n});
      end
      cells.sort() with (item.cycle * 4096 + frames[item.id].port);

      foreach (cells[e]) begin
        t = cells[e].cycle;
        id = cells[e].id;
        k = cells[e].index;
        f = frames[id];
        p = f.port;
        c = f.cls;
        key_s = p * NumClasses + c;
        key_h = np * NumClasses + key_s;

        // refunds whose latest time has passed
        while (refunds.size() > 0 && refunds[0].cycle <= t) begin
          adm_refund_hi(refunds[0].id, t);
          void'(refunds.pop_front());
        end
        if (state[id] == 2) continue;

        adm_seen(key_s, t, seen_s_lo, seen_s_hi);
        adm_seen(key_h, t, seen_h_lo, seen_h_hi);
        adm_seen(key_shared, t, seen_shared_lo, seen_shared_hi);
        adm_seen(key_stored, t, seen_stored_lo, seen_stored_hi);
        free_max = effective_free(seen_shared_lo);
        free_min = effective_free(seen_shared_hi);
        raw_max = raw_free(seen_shared_lo);
        raw_min = raw_free(seen_shared_hi);
        nobuf_ok = (num_cells - seen_stored_hi) <= 4 * np;
        left = frames[id].departures > 0;

        // decision for this cell
        if (!lossless[c]) begin
          if (k == 0) begin
            admit_ok  = longint'(seen_s_lo) * 16 < longint'(free_max) << alpha[c];
            refuse_ok = longint'(seen_s_hi) * 16 >= longint'(free_min) << alpha[c];
            reasons   = AdmSop;
          end else begin
            admit_ok  = free_max > 0;
            refuse_ok = free_min == 0;
            reasons   = AdmMid;
          end
          if (floor_possible(p, t)) refuse_ok = 1;
          shared_ok   = admit_ok;
          shared_sure = 1;
        end else begin
          assert_maybe = seen_s_hi >= xoff_thr[c] || raw_min < shared_floor;
          assert_sure = seen_s_lo >= xoff_thr[c] || raw_max < shared_floor;
          release_maybe = rs_lo[p][c] + rh_lo[p][c] < xon_thr[c] && seen_h_lo == 0 &&
              raw_max >= shared_floor;
          release_sure = rs_hi[p][c] + rh_hi[p][c] < xon_thr[c] && seen_h_hi == 0 &&
              raw_min >= shared_floor;
          xoff_maybe[p][c] = xoff_maybe[p][c] ? !(release_sure && !assert_maybe) : assert_maybe;
          xoff_sure[p][c] = xoff_sure[p][c] ? (!release_maybe || assert_sure) : assert_sure;
          shared_ok = !xoff_sure[p][c] && seen_s_lo < xoff_thr[c] && free_max > 0;
          shared_sure = !xoff_maybe[p][c] && seen_s_hi < xoff_thr[c] && free_min > 0;
          head_ok = !shared_sure && seen_h_lo < headroom[c];
          refuse_ok = !shared_sure && seen_h_hi >= headroom[c];
          admit_ok = shared_ok || head_ok;
          reasons = AdmHeadroom;
        end
        if (nobuf_ok) begin
          refuse_ok = 1;
          reasons   = reasons | AdmNobuf;
        end
        if (refuse_ok) adm_allowed[id] |= reasons;
        if (!admit_ok) path_ok[id] = 0;

        // charges
        if (left) begin
          if (!admit_ok)
            adm_error($sformatf(
                      "frame %0d (port %0d class %0d len %0d) left the block, cell %0d in cycle %0d is refused by the rules (count %0d..%0d, free shared pool %0d..%0d)",
                      id,
                      p,
                      c,
                      f.len,
                      k,
                      t,
                      seen_s_lo,
                      seen_s_hi,
                      free_min,
                      free_max
                      ));
          adm_charge(id, p, c, shared_ok, head_ok, 1);
        end else begin
          if (refuse_ok && state[id] == 0) begin
            // the earliest the frame can give its cells back
            adm_refund_lo(id, t);
            refunds.push_back('{cycle: f.arrive_last_cycle + AdmRefundLag + log_delay, id: id,
                              index: 0});
            refunds.sort() with (item.cycle);
          end
          if (refuse_ok && !admit_ok) state[id] = 2;
          else if (refuse_ok || state[id] == 1) begin
            state[id] = 1;
            adm_charge(id, p, c, shared_ok, head_ok, 0);
          end else begin
            adm_charge(id, p, c, shared_ok, head_ok, 1);
          end
        end
        adm_record_frame(id, t);
      end

      // outcomes and the bounds of each discard counter
      foreach (adm_allowed[i]) begin
        if (path_ok[i]) adm_allowed[i] |= AdmAdmit;
        f = frames[i];
        bits = adm_allowed[i];
        if ($countones(bits) == 1) adm_exact++;
        if (f.departures > 0) continue;
        if ((bits & AdmDrops) == 0) begin
          adm_error($sformatf(
                    "frame %0d (port %0d class %0d len %0d, cycles %0d..%0d) was discarded where the rules admit every cell",
                    i,
                    f.port,
                    f.cls,
                    f.len,
                    f.arrive_first_cycle,
                    f.arrive_last_cycle
                    ));
          continue;
        end
        for (int r = 0; r < AdmReasons; r++)
        if (bits & (AdmSop << r)) begin
          adm_drop_max[f.port][r]++;
          if ((bits & AdmDrops) == (AdmSop << r)) adm_drop_min[f.port][r]++;
        end
      end
    endfunction

    // Entries of a sorted queue at or before a cycle
    function int count_until(ref longint times[$], input longint cycle);
      int lo;
      int hi;
      int mid;
      lo = 0;
      hi = times.size();
      while (lo < hi) begin
        mid = (lo + hi) / 2;
        if (times[mid] <= cycle) lo = mid + 1;
        else hi = mid;
      end
      return lo;
    endfunction

    function int bank_free_low(int bank, longint cycle);
      return num_cells / num_banks - count_until(bank_takes[bank], cycle + AdmTakeLead) +
          count_until(bank_gives[bank], cycle - AdmGiveLag);
    endfunction

    function bit floor_possible(int port, longint cycle);
      int pair;
      if (rotation_origin < 0) return 0;
      for (longint at = cycle - AdmFloorEarly; at <= cycle + AdmFloorLate; at++) begin
        pair = int'(((longint'(port) + at - rotation_origin) % (num_banks / 2) + num_banks / 2) %
                    (num_banks / 2));
        if (bank_free_low(2 * pair, at) <= lossy_floor + AdmFloorMargin &&
            bank_free_low(2 * pair + 1, at) <= lossy_floor + AdmFloorMargin)
          return 1;
      end
      return 0;
    endfunction

    // One cell charged: to both bounds when the frame surely holds it, else to the upper only
    function void adm_charge(int id, int p, int c, bit shared_ok, bit head_ok, bit sure);
      bit to_shared_lo;
      bit to_head_lo;
      to_shared_lo = sure && shared_ok && !head_ok;
      to_head_lo   = sure && head_ok && !shared_ok;
      if (!lossless[c]) begin
        to_shared_lo = sure;
        head_ok = 0;
        shared_ok = 1;
      end
      if (shared_ok) begin
        rs_hi[p][c]++;
        rshared_hi++;
        cs_hi[id]++;
      end
      if (head_ok) begin
        rh_hi[p][c]++;
        ch_hi[id]++;
      end
      if (to_shared_lo) begin
        rs_lo[p][c]++;
        rshared_lo++;
        cs_lo[id]++;
      end
      if (to_head_lo) begin
        rh_lo[p][c]++;
        ch_lo[id]++;
      end
      rstored_hi++;
      if (sure) rstored_lo++;
    endfunction

    function void adm_refund_lo(int id, longint cycle);
      int p;
      int c;
      p = frames[id].port;
      c = frames[id].cls;
      rs_lo[p][c] -= cs_lo[id];
      rh_lo[p][c] -= ch_lo[id];
      rshared_lo -= cs_lo[id];
      rstored_lo -= cs_lo[id] + ch_lo[id];
      cs_lo[id] = 0;
      ch_lo[id] = 0;
      adm_record_frame(id, cycle);
    endfunction

    function void adm_refund_hi(int id, longint cycle);
      int p;
      int c;
      p = frames[id].port;
      c = frames[id].cls;
      rs_hi[p][c] -= cs_hi[id];
      rh_hi[p][c] -= ch_hi[id];
      rshared_hi -= cs_hi[id];
      rstored_hi -= cs_hi[id] + ch_hi[id];
      cs_hi[id] = 0;
      ch_hi[id] = 0;
      adm_record_frame(id, cycle);
    endfunction

    // The counts a frame touches, as they stand after a change
    function void adm_record_frame(int id, longint cycle);
      int p;
      int c;
      int key_s;
      p = frames[id].port;
      c = frames[id].cls;
      key_s = p * NumClasses + c;
      adm_record(key_s, cycle, rs_lo[p][c], rs_hi[p][c]);
      adm_record(num_ports * NumClasses + key_s, cycle, rh_lo[p][c], rh_hi[p][c]);
      adm_record(2 * num_ports * NumClasses, cycle, rshared_lo, rshared_hi);
      adm_record(2 * num_ports * NumClasses + 1, cycle, rstored_lo, rstored_hi);
    endfunction


    // XON RELEASE
    // A freed cell leaves the count between AdmReadAhead cycles before the beat that carries
    // it and AdmFreeLag cycles after, and XOFF falls within XonLag cycles of the release.
    localparam int AdmReadAhead = 64;
    localparam int AdmFreeLag = 32;
    localparam int XonLag = 16;

    // Earliest and latest cycle after after_cycle in which XOFF of (port, class) may fall,
    // for a class whose frames all leave complete and whose count must drop below XON_THR.
    // Frees refund the headroom count first, so it is zero by then when XOFF_THR is above
    // XON_THR and the free shared pool stays above the floor.
    function void xon_window(int port, int cls, longint after_cycle, output longint earliest,
                             output longint latest);
      adm_event_t early[$];
      adm_event_t late[$];
      frame_t f;
      int beats;
      int last_beat;
      int count_lo;
      int count_hi;
      int next_early;
      int next_late;
      earliest = -1;
      latest   = -1;
      foreach (frames[i]) begin
        f = frames[i];
        if (f.generation != generation || f.port != port || f.cls != cls) continue;
        if (f.fate != FATE_ELIGIBLE || f.departures == 0) continue;
        beats = (f.len + 31) / 32;
        for (int n = 0; n < cells_of(f.len); n++) begin
          last_beat = (2 * n + 1 < beats) ? 2 * n + 1 : beats - 1;
          early.push_back('{cycle: f.arrive_first_cycle + last_beat, id: i, index: 1});
          late.push_back('{cycle: f.arrive_first_cycle + last_beat, id: i, index: 1});
          early.push_back('{cycle: f.leave_first_cycle + 2 * n - AdmReadAhead, id: i, index: -1
                          });
          late.push_back('{
                         cycle:
                         f.leave_last_cycle
                         - (
                         beats - 1 - last_beat
                         ) +
                         AdmFreeLag
                         + (
                         f.truncated ? 2 * cells_of(f.len) : 0
                         ),
                         id: i, index: -1});
        end
      end
      early.sort() with (item.cycle * 2 + (item.index > 0 ? 0 : 1));
      late.sort() with (item.cycle * 2 + (item.index > 0 ? 0 : 1));
      count_lo = 0;
      foreach (early[e]) begin
        count_lo += early[e].index;
        if (early[e].cycle >= after_cycle && count_lo < xon_thr[cls] && earliest < 0)
          earliest = early[e].cycle;
      end
      count_hi = 0;
      foreach (late[e]) begin
        count_hi += late[e].index;
        if (late[e].cycle >= after_cycle && count_hi < xon_thr[cls] && latest < 0)
          latest = late[e].cycle + XonLag;
      end
    endfunction


    // CELL LOG RETURNS
    // Cells stored and refunds seen at the unit boundary since the last reset. A stored cell of
    // a discarded frame is refunded on its port's log lane exactly log_delay cycles after its
    // write, and a stored cell of an enqueued frame never is. Lane NUM_OUTPUTS + p is the log
    // of port p.
    int log_errors;
    int log_expected;
    int log_matched;
    string log_messages[$];

    function void log_clear();
      log_writes.delete();
      log_refunds.delete();
      write_bank.delete();
      foreach (bank_takes[b]) begin
        bank_takes[b].delete();
        bank_gives[b].delete();
      end
    endfunction

    function void log_write(longint cycle, int port, int id, int index, int bank);
      log_writes.push_back('{cycle: cycle, port: port, id: id, index: index, bank: bank});
      bank_takes[bank].push_back(cycle);
      write_bank[cycle * 64 + port] = bank;
    endfunction

    function void log_refund(longint cycle, int lane, int port, int cls);
      longint key;
      log_refunds.push_back('{cycle: cycle, lane: lane, port: port, cls: cls});
      key = (cycle - log_delay) * 64 + port;
      if (log_lane(lane) && write_bank.exists(key)) bank_gives[write_bank[key]].push_back(cycle);
    endfunction

    // A cell an output freed, pushed onto its free list a few cycles later
    function void output_free(longint cycle, int bank);
      bank_gives[bank].push_back(cycle);
    endfunction

    function bit log_lane(int lane);
      return lane >= log_lane_base && lane < log_lane_base + num_ports;
    endfunction

    // A frame of this run that stored cells and never left was discarded
    function bit frame_discarded(int id);
      return frames[id].generation == generation && frames[id].fate != FATE_ABORTED &&
          frames[id].fate != FATE_PENDING && frames[id].departures == 0;
    endfunction

    function void log_error(string what);
      log_errors++;
      if (log_messages.size() < 8) log_messages.push_back(what);
    endfunction

    // Every log refund due in from_cycle..to_cycle-1 against those seen there, one port and
    // cycle at a time, since a port writes at most one cell a cycle.
    function void log_check(longint from_cycle, longint to_cycle);
      int expected_cls[longint];
      int expected_write[longint];
      int seen_cls[longint];
      longint key;
      longint due;
      cell_write_t w;
      refund_t r;
      log_errors = 0;
      log_expected = 0;
      log_matched = 0;
      log_messages.delete();

      foreach (log_writes[i]) begin
        w = log_writes[i];
        due = w.cycle + log_delay;
        if (due < from_cycle || due >= to_cycle) continue;
        if (w.id < 0) begin
          log_error($sformatf("port %0d wrote a cell in cycle %0d that matches no frame", w.port,
                              w.cycle));
          continue;
        end
        if (!frame_discarded(w.id)) continue;
        key = due * 64 + w.port;
        expected_cls[key] = frames[w.id].cls;
        expected_write[key] = i;
        log_expected++;
      end

      foreach (log_refunds[i]) begin
        r = log_refunds[i];
        if (r.cycle < from_cycle || r.cycle >= to_cycle || !log_lane(r.lane)) continue;
        key = r.cycle * 64 + r.port;
        if (seen_cls.exists(key))
          log_error($sformatf("two log refunds of port %0d in cycle %0d", r.port, r.cycle));
        seen_cls[key] = r.cls;
        if (!expected_cls.exists(key)) begin
          log_error($sformatf(
                    "refund of port %0d class %0d on lane %0d in cycle %0d, no discarded cell written in cycle %0d",
                    r.port, r.cls, r.lane, r.cycle, r.cycle - log_delay));
        end else if (expected_cls[key] != r.cls) begin
          log_error($sformatf("refund of port %0d in cycle %0d names class %0d, the cell is of class %0d",
                              r.port, r.cycle, r.cls, expected_cls[key]));
        end else begin
          log_matched++;
        end
      end

      foreach (expected_cls[k])
      if (!seen_cls.exists(k)) begin
        w = log_writes[expected_write[k]];
        log_error($sformatf(
                  "cell %0d of discarded frame %0d, written by port %0d in cycle %0d, not refunded in cycle %0d",
                  w.index, w.id, w.port, w.cycle, w.cycle + log_delay));
      end
    endfunction

    // Cells a port wrote in from_cycle..to_cycle-1, and log refunds of that port one delay later
    function void log_rates(int port, longint from_cycle, longint to_cycle, output int written,
                            output int returned);
      written  = 0;
      returned = 0;
      foreach (log_writes[i])
      if (log_writes[i].port == port && log_writes[i].cycle >= from_cycle &&
          log_writes[i].cycle < to_cycle)
        written++;
      foreach (log_refunds[i])
      if (log_refunds[i].port == port && log_lane(log_refunds[i].lane) &&
          log_refunds[i].cycle >= from_cycle + log_delay && log_refunds[i].cycle < to_cycle + log_delay)
        returned++;
    endfunction

  endclass

  htm_tb_ref_model model;

endpackage
