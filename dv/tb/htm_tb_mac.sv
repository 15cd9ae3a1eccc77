// MAC model of one ingress port: frames at a set load, pausing lossless classes on XOFF.
module htm_tb_mac #(
    parameter int PORT = 0,
    parameter int DEST_W = 6,
    parameter int TUSER_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire run,  // out of reset as the block sees it, one cycle early
    input wire [63:0] cycle,
    input wire [63:0] timebase_ns,
    output logic [255:0] tdata,
    output logic [31:0] tkeep,
    output logic tlast,
    output logic [TUSER_W-1:0] tuser,
    output logic tvalid,
    input wire tready,
    input wire [7:0] xoff
);
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;

  localparam int ErrorBit = TUSER_W - 1;

  htm_tb_rng rng;
  htm_tb_rng pause_rng;  // apart from rng, so the frames do not depend on the XOFF times
  int credit;
  bit in_frame;
  int unsigned id;
  int len;
  int offset;
  int dest;
  int cls;
  int unsigned seq;
  bit err;
  longint xoff_since[NumClasses];
  int pause_delay[NumClasses];  // ns from the XOFF rise to the last frame start of the class
  longint frames_started;
  int gap_left;

  initial begin
    rng = null;
    pause_rng = null;
  end

  // BEAT CONTENTS
  function automatic void drive_beat();
    tdata  <= htm_tb_payload::beat_data(id, PORT, dest, cls, seq, len, offset);
    tkeep  <= htm_tb_payload::beat_keep(len, offset);
    tlast  <= (offset + BeatBytes >= len);
    tuser  <= {(offset + BeatBytes >= len) && err, DEST_W'(dest), 3'(cls)};
    tvalid <= 1'b1;
  endfunction

  // NEXT FRAME
  function automatic bit class_paused(int c, longint ns);
    int delay;
    if (traffic.xoff_delay_ns < 0) return 0;
    delay = (traffic.xoff_delay_max_ns > traffic.xoff_delay_ns) ? pause_delay[c] :
        traffic.xoff_delay_ns;
    return xoff_since[c] >= 0 && ns >= xoff_since[c] + delay;
  endfunction

  function automatic bit pick_frame(longint ns);
    int choices[$];
    int kind;
    int bad_pct;
    for (int c = 0; c < NumClasses; c++)
    if (traffic.class_enable[c] && !class_paused(c, ns) &&
        (traffic.port_classes[PORT] < 0 || traffic.port_classes[PORT][c]))
      choices.push_back(c);
    if (choices.size() == 0) return 0;
    cls  = choices[rng.range(0, choices.size()-1)];
    dest = rng.range(traffic.dest_lo, traffic.dest_hi);
    len  = rng.range(traffic.len_min, traffic.len_max);
    err  = 0;
    // drawn only when set, so the stimulus of every other test is unchanged
    if (traffic.len_edge_pct > 0 && rng.percent(traffic.len_edge_pct))
      len = (rng.range(0, 2) == 2) ? MaxFrame : MinFrame + rng.range(0, 1);
    if (traffic.port_dest[PORT] >= 0) dest = traffic.port_dest[PORT];
    if (traffic.port_len[PORT] > 0 &&
        (traffic.port_len_pct >= 100 || rng.percent(traffic.port_len_pct)))
      len = traffic.port_len[PORT];
    bad_pct = (traffic.port_bad_pct[PORT] >= 0) ? traffic.port_bad_pct[PORT] : traffic.bad_pct;
    if (bad_pct > 0 && rng.percent(bad_pct)) begin
      kind = (traffic.bad_kind >= 0) ? traffic.bad_kind :
          rng.range(0, traffic.allow_dest_error ? 3 : 2);
      case (kind)
        0: err = 1;
        1: len = rng.range(1, MinFrame - 1);
        2: len = rng.range(MaxFrame + 1, MaxFrame + 200);
        default: dest = rng.range(model.num_dests, (1 << DEST_W) - 1);
      endcase
    end
    id = model.new_frame(PORT, dest, cls, len, err);
    seq = model.frames[id].seq;
    offset = 0;
    return 1;
  endfunction

  // A frame the test asked for, sent as soon as the port is free
  function automatic void pick_directed();
    directed_t d;
    d = model.take_directed(PORT);
    cls = d.cls;
    dest = d.dest;
    len = d.len;
    err = 0;
    id = model.new_frame(PORT, dest, cls, len, err);
    seq = model.frames[id].seq;
    offset = 0;
  endfunction

  // A periodic port starts its frames in fixed cycles and ignores the pacing credit. The first
  // beat goes out in the cycle after the one this is decided in.
  function automatic bit start_allowed();
    longint offset;
    if (traffic.port_frames[PORT] == 0) return 0;
    if (traffic.period_cycles[PORT] <= 0) return credit >= 0;
    offset = longint'(cycle) + 1 - traffic.period_origin - traffic.period_skew[PORT];
    return offset % traffic.period_cycles[PORT] == 0;
  endfunction

  // DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (in_frame && rng != null) model.frame_aborted(id);
      in_frame = 0;
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      credit = 0;
      gap_left = 0;
      for (int c = 0; c < NumClasses; c++) xoff_since[c] = -1;
    end else begin
      if (rng == null) rng = new(traffic.seed * 64 + PORT + 1);
      if (pause_rng == null) pause_rng = new(traffic.seed * 64 + PORT + 33);

      // XOFF as seen by the MAC
      for (int c = 0; c < NumClasses; c++)
      if (!xoff[c]) begin
        xoff_since[c] = -1;
      end else if (xoff_since[c] < 0) begin
        xoff_since[c] = longint'(timebase_ns);
        if (traffic.xoff_delay_max_ns > traffic.xoff_delay_ns)
          pause_delay[c] = pause_rng.range(traffic.xoff_delay_ns, traffic.xoff_delay_max_ns);
      end

      // line-rate pacing
      if (traffic.enable[PORT] && credit < CreditScale * MaxFrame)
        credit = credit + LineCreditPerCycle * traffic.load_pct[PORT] / 100;

      if (tvalid && tready) begin
        if (tlast) begin
          model.frame_arrived(id, longint'(cycle), longint'(timebase_ns));
          in_frame = 0;
        end else begin
          offset = offset + BeatBytes;
          // A last cell of one beat waits a cycle more, so every cell ends on the same cadence.
          if (traffic.cell_gap > 0 && offset % CellBytes == 0)
            gap_left = traffic.cell_gap + ((len - offset <= BeatBytes) ? 1 : 0);
        end
      end

      if (!run) begin
        tvalid <= 1'b0;
      end else if (in_frame && gap_left > 0) begin
        tvalid <= 1'b0;
        gap_left--;
      end else if (in_frame) begin
        drive_beat();
      end else if (model.directed_pending(PORT)) begin
        pick_directed();
        in_frame = 1;
        frames_started++;
        model.frame_started(id, longint'(cycle) + 1);
        drive_beat();
      end else if (traffic.enable[PORT] && start_allowed() &&
                   pick_frame(longint'(timebase_ns))) begin
        in_frame = 1;
        frames_started++;
        if (traffic.port_frames[PORT] > 0) traffic.port_frames[PORT]--;
        credit = credit - CreditScale * (len + FrameOverhead);
        model.frame_started(id, longint'(cycle) + 1);
        drive_beat();
      end else begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
      end
    end
  end

  function automatic bit busy();
    return in_frame;
  endfunction

endmodule
