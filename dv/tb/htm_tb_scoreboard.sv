package htm_tb_sb_pkg;
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;

  // Frame in progress on one output
  typedef struct {
    bit active;
    int id;  // -1 for a frame that matches no stimulus
    int offset;
    int mismatches;
    int src;
    int dest;
    int cls;
    longint first_cycle;
    longint first_ns;
    int window;
  } out_state_t;

  class htm_tb_scoreboard;
    htm_tb_ref_model m;
    int num_outputs;
    out_state_t st[];
    int voq_busy[longint];  // output carrying a frame of the VOQ
    longint offer_cycle[];  // set by the sink: first cycle the beat was offered
    int offer_window[];  // set by the sink: window open when the first beat was offered
    bit frame_held[];  // set by the sink: a beat of the frame waited before the deadline
    bit held_frames[int];
    longint first_offer[int];  // cycle an uplink frame's first beat was first offered

    // per output results
    int tx_frames[];
    longint tx_bytes[];
    int truncated[];

    function new(htm_tb_ref_model model);
      m = model;
      num_outputs = model.num_ports + 1;
      st = new[num_outputs];
      tx_frames = new[num_outputs];
      tx_bytes = new[num_outputs];
      truncated = new[num_outputs];
      offer_cycle = new[num_outputs];
      offer_window = new[num_outputs];
      foreach (offer_window[o]) offer_window[o] = -1;
      frame_held = new[num_outputs];
      reset();
    endfunction

    function void reset();
      foreach (st[o]) begin
        st[o].active = 0;
        tx_frames[o] = 0;
        tx_bytes[o]  = 0;
        truncated[o] = 0;
      end
      voq_busy.delete();
    endfunction

    // COUNTER_CLEAR: the output counts start again
    function void clear_counts();
      foreach (st[o]) begin
        tx_frames[o] = 0;
        tx_bytes[o]  = 0;
        truncated[o] = 0;
      end
    endfunction

    function string out_name(int o);
      return (o == m.num_ports) ? "packet path" : $sformatf("uplink %0d", o);
    endfunction

    // FIRST BEAT
    function int decode_header(logic [255:0] data, logic [31:0] keep);
      int unsigned id;
      frame_t f;
      if (keep[HeaderBytes-1:0] != '1) return -1;
      id = data[31:0];
      if (id >= m.frames.size()) return -1;
      if (data[95:88] != HeaderMagic) return -1;
      if (data[127:112] != ~id[15:0]) return -1;
      f = m.frames[id];
      if (data[63:32] != f.seq || data[71:64] != f.port[7:0]) return -1;
      return int'(id);
    endfunction

    function void first_beat(int o, logic [255:0] data, logic [31:0] keep, int src, int dest,
                             int cls, longint cycle, longint ns);
      frame_t f;
      int id;
      string where;
      id = decode_header(data, keep);
      st[o] = '{
          active: 1,
          id: id,
          offset: 0,
          mismatches: 0,
          src: src,
          dest: dest,
          cls: cls,
          first_cycle: cycle,
          first_ns: ns,
          window: -1
      };
      where = $sformatf("%s cycle %0d", out_name(o), cycle);
      check(id >= 0, $sformatf("%s: frame matches no ingress frame", where));
      if (id < 0) return;
      f = m.frames[id];
      where = $sformatf(
          "%s frame %0d (port %0d dest %0d class %0d seq %0d len %0d)",
          where,
          id,
          f.port,
          f.dest,
          f.cls,
          f.seq,
          f.len
      );
      check(src == f.port && dest == f.dest && cls == f.cls, $sformatf(
            "%s: tuser src %0d dest %0d class %0d", where, src, dest, cls));
      check(f.fate == FATE_ELIGIBLE && f.generation == m.generation, $sformatf(
            "%s: frame should not leave (fate %s)", where, f.fate.name()));
      check(f.departures == 0, $sformatf("%s: duplicate", where));
      check(f.arrive_last_cycle >= 0 && f.arrive_last_cycle < cycle, $sformatf(
            "%s: leaves before its last beat arrived", where));

      // one output at a time per VOQ
      begin
        longint voq;
        voq = (longint'(f.dest) << 3) | f.cls;
        check(!voq_busy.exists(voq), $sformatf(
              "%s: VOQ already in progress on %s",
              where,
              voq_busy.exists(
                  voq
              ) ? out_name(
                  voq_busy[voq]
              ) : ""
              ));
        voq_busy[voq] = o;
      end

      m.frames[id].departures++;
      m.frames[id].out = o;
      m.frames[id].leave_first_cycle = cycle;
      m.frames[id].leave_first_ns = ns;

      if (o < m.num_ports) uplink_first_beat(o, id, cycle, ns, where);
      else packet_first_beat(id, ns, where);
    endfunction

    // Window rules: open, row, wire time before the deadline
    function void uplink_first_beat(int o, int id, longint cycle, longint ns, string where);
      int w;
      window_t win;
      frame_t f;
      longint offered;
      longint offered_ns;
      f = m.frames[id];
      // a first beat held by the sink may be taken after its slot has ended
      w = offer_window[o];
      check(w >= 0, $sformatf("%s: uplink not open", where));
      if (w < 0) return;
      win = m.windows[w];
      st[o].window = w;
      m.frames[id].window = w;
      // A first beat in the cycle of circuit_down or the one after has started and is truncated.
      // A first beat held by the sink is judged by the cycle it was first offered.
      offered = (offer_cycle[o] > 0 && offer_cycle[o] <= cycle) ? offer_cycle[o] : cycle;
      offered_ns = cycle_to_ns(offered);
      first_offer[id] = offered;
      check(offered > win.open_cycle && (win.down_cycle < 0 || offered <= win.down_cycle + 1),
            $sformatf(
            "%s: outside the window (open cycle %0d, down cycle %0d)",
            where,
            win.open_cycle,
            win.down_cycle
            ));
      check(f.dest == win.row, $sformatf("%s: uplink serves row %0d", where, win.row));
      check(offered_ns + m.frame_wire_ns(f.len) <= win.deadline_ns, $sformatf(
            "%s: starts at %0d ns, wire time %0d ns passes the deadline %0d ns",
            where,
            offered_ns,
            m.frame_wire_ns(
                f.len
            ),
            win.deadline_ns
            ));
      if (m.windows[w].first_beat_cycle < 0) m.windows[w].first_beat_cycle = cycle;
      m.windows[w].frames++;
    endfunction

    // Packet-path rules: starvation enabled, nothing of a row inside its handback lead
    function void packet_first_beat(int id, longint ns, string where);
      frame_t f;
      bit in_handback;
      f = m.frames[id];
      check(m.starve_ns[f.cls] != 0, $sformatf(
            "%s: packet path with STARVE_NS zero for the class", where));
      in_handback = 0;
      foreach (m.served[i])
      if (m.served[i].row == f.dest && ns >= m.handback_start_ns(i) &&
          ns < m.served[i].boundary_ns)
        in_handback = 1;
      check(!in_handback, $sformatf("%s: packet path starts a frame inside the handback lead", where
            ));
    endfunction

    // EVERY BEAT
    function void beat(int o, logic [255:0] data, logic [31:0] keep, bit last, bit err, int src,
                       int dest, int cls, longint cycle, longint ns);
      frame_t f;
      int id;
      int valid_bytes;
      bit keep_ok;
      string where;
      if (!st[o].active) first_beat(o, data, keep, src, dest, cls, cycle, ns);
      id = st[o].id;
      where = $sformatf("%s cycle %0d frame %0d", out_name(o), cycle, id);
      check(src == st[o].src && dest == st[o].dest && cls == st[o].cls, $sformatf(
            "%s: tuser changed within the frame", where));
      check(!err || last, $sformatf("%s: error marker on a beat without tlast", where));

      if (!(last && err)) begin
        valid_bytes = $countones(keep);
        tx_bytes[o] += valid_bytes;
        if (id >= 0) begin
          f = m.frames[id];
          if (last)
            keep_ok = (keep == ((33'h1 << (f.len - st[o].offset)) - 1)) &&
              (f.len - st[o].offset <= BeatBytes) && (f.len > st[o].offset);
          else keep_ok = (keep == '1) && (st[o].offset + BeatBytes < f.len);
          check(keep_ok, $sformatf(
                "%s: tkeep %h at byte %0d of %0d", where, keep, st[o].offset, f.len));
          for (int k = 0; k < BeatBytes; k++)
          if (keep[k] && st[o].offset + k < f.len)
            if (data[8*k+:8] != frame_byte(
                    f.id, f.port, f.dest, f.cls, f.seq, f.len, st[o].offset + k
                ))
              st[o].mismatches++;
        end
        st[o].offset += BeatBytes;
      end

      if (last) last_beat(o, err, cycle, ns);
    endfunction

    function void last_beat(int o, bit err, longint cycle, longint ns);
      int id;
      int w;
      frame_t f;
      string where;
      id = st[o].id;
      st[o].active = 0;
      tx_frames[o]++;
      if (err) truncated[o]++;
      if (id < 0) return;
      f = m.frames[id];
      where = $sformatf("%s cycle %0d frame %0d (len %0d)", out_name(o), cycle, id, f.len);
      voq_busy.delete((longint'(f.dest) << 3) | f.cls);
      check(st[o].mismatches == 0, $sformatf("%s: %0d payload bytes differ", where, st[o].mismatches
            ));
      m.frames[id].truncated = err;
      m.frames[id].leave_last_cycle = cycle;
      m.frames[id].leave_last_ns = ns;

      w = st[o].window;
      if (o == m.num_ports) begin
        check(!err, $sformatf("%s: truncated on the packet path", where));
        return;
      end
      if (w < 0) return;
      if (err) begin
        m.windows[w].truncated++;
        check(
            (m.windows[w].down_cycle >= 0 && cycle >= m.windows[w].down_cycle) ||
                  ns >= m.windows[w].deadline_ns,
            $sformatf(
            "%s: truncated at %0d ns, before circuit_down (cycle %0d) or the deadline (%0d ns)",
            where,
            ns,
            m.windows[w].down_cycle,
            m.windows[w].deadline_ns
            ));
      end else begin
        // a frame whose sink held a beat before the deadline may end after it
        if (frame_held[o]) held_frames[id] = 1;
        check(
            ns <= m.windows[w].deadline_ns || frame_held[o], $sformatf(
            "%s: last beat at %0d ns after the deadline %0d ns", where, ns, m.windows[w].deadline_ns
            ));
        m.windows[w].carried_ns += m.frame_wire_ns(f.len);
      end
      if (st[o].first_ns + m.frame_wire_ns(f.len) > m.windows[w].last_end_ns)
        m.windows[w].last_end_ns = st[o].first_ns + m.frame_wire_ns(f.len);
    endfunction

    // Frames in progress at a reset are abandoned
    function void abandon();
      foreach (st[o]) st[o].active = 0;
      voq_busy.delete();
    endfunction

    function bit idle();
      foreach (st[o]) if (st[o].active) return 0;
      return 1;
    endfunction

    // ORDER AFTER THE RUN
    // Per VOQ: frames leave one at a time, and no frame leaves ahead of one it must follow.
    // The latest arrival seen so far on each port stands for every earlier frame of that port.
    function void check_order();
      int by_voq[longint][$];
      int ids[$];
      int latest[int];  // port to the latest-arriving frame that has left
      frame_t a;
      frame_t b;
      int violations;
      int overlaps;
      violations = 0;
      overlaps = 0;
      foreach (m.frames[i])
      if (m.frames[i].departures > 0)
        by_voq[(longint'(m.frames[i].dest)<<3)|m.frames[i].cls].push_back(i);
      foreach (by_voq[v]) begin
        ids = by_voq[v];
        ids.sort() with (m.frames[item].leave_first_cycle);
        latest.delete();
        for (int k = 0; k < ids.size(); k++) begin
          b = m.frames[ids[k]];
          if (k > 0 && m.frames[ids[k-1]].leave_last_cycle >= b.leave_first_cycle) begin
            overlaps++;
            if (overlaps <= 5)
              $display("order: frame %0d starts at cycle %0d before frame %0d of its VOQ ends",
                       b.id, b.leave_first_cycle, ids[k-1]);
          end
          foreach (latest[p])
          if (!m.order_allows(latest[p], ids[k])) begin
            a = m.frames[latest[p]];
            violations++;
            if (violations <= 5)
              $display(
                  "order: frame %0d (port %0d seq %0d arrived %0d, left %0d..%0d) then frame %0d (port %0d seq %0d arrived %0d, left %0d..%0d)",
                  a.id,
                  a.port,
                  a.seq,
                  a.arrive_last_cycle,
                  a.leave_first_cycle,
                  a.leave_last_cycle,
                  b.id,
                  b.port,
                  b.seq,
                  b.arrive_last_cycle,
                  b.leave_first_cycle,
                  b.leave_last_cycle
              );
          end
          if (!latest.exists(b.port) ||
              m.frames[latest[b.port]].arrive_last_cycle < b.arrive_last_cycle)
            latest[b.port] = ids[k];
        end
      end
      check(overlaps == 0, $sformatf("%0d frames start before the frame ahead in their VOQ ends",
                                     overlaps));
      check(violations == 0, $sformatf("%0d frames leave out of flow order", violations));
    endfunction

  endclass

  htm_tb_scoreboard sb;

endpackage
