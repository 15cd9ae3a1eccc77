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
    int pause_quanta[NumClasses];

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
      end
      foreach (open_window[u]) open_window[u] = -1;
      windows.delete();
      served.delete();
      commits  = 0;
      dup_rows = 0;
    endfunction

    function longint flow_key(int port, int dest, int cls);
      return (longint'(port) << 32) | (longint'(dest) << 8) | longint'(cls);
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

    function void add_served(longint boundary_ns, int row);
      served.push_back('{boundary_ns: boundary_ns, row: row});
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
            28:
            r = '{ACC_SH, (headroom[index] << 16) | 4, 32'hFFFF_000F, "ALPHA_HEADROOM"};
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

  endclass

  htm_tb_ref_model model;

endpackage
