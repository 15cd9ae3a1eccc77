// Room before the deadline and the projection of an uplink's dispatched frames.
module htm_drain_room (
    clk,
    rst_n,
    upl_tb_q,
    upl_tb_step,
    ctx_deadline_q,
    ctx_start_q,
    ctx_view_ok,
    upl_active,
    upl_open,
    upl_start,
    upl_stall,
    lst_oldest_valid,
    lst_oldest_wire,
    lst_pend_wire,
    disp_xfer,
    disp_wire_q,
    ctx_dl_start_q,
    room_now_q,
    room_busy_eff,
    disp_latest,
    room_hold
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = 34;  // times modulo 2^34 ns, twice the longest slot
  localparam WIRE_W = 24;
  localparam START_LAG_NS = 8;  // two cycles from the fit check to the first beat, up to 4 ns each
  localparam DISPATCH_NS = 48;  // dispatch to first beat bound, see the unit note
  localparam [REL_W-1:0] DISPATCH_LEAD = {{(REL_W - 32) {1'b0}}, DISPATCH_NS[31:0]};

  input wire clk;
  input wire rst_n;
  input wire [REL_W-1:0] upl_tb_q;
  input wire [2:0] upl_tb_step;
  input wire [REL_W-1:0] ctx_deadline_q;
  input wire [REL_W-1:0] ctx_start_q;
  input wire ctx_view_ok;
  input wire upl_active;
  input wire upl_open;
  input wire upl_start;
  input wire upl_stall;
  input wire lst_oldest_valid;
  input wire [WIRE_W-1:0] lst_oldest_wire;
  // the pending wire time never reaches above PEND_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REL_W-1:0] lst_pend_wire;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire disp_xfer;
  input wire [WIRE_W-1:0] disp_wire_q;
  output reg [REL_W-1:0] ctx_dl_start_q;  // deadline less the start lag
  output reg signed [REL_W-1:0] room_now_q;  // for a frame dispatched now
  output wire signed [REL_W-1:0] room_busy_eff;  // for a frame behind those already dispatched
  output wire [REL_W-1:0] disp_latest;  // latest start of the frame in transfer
  output wire room_hold;  // a rebase for a late ready is under way

  reg [REL_W-1:0] ctx_dl_disp_q;  // deadline less the start lag and the dispatch bound
  reg signed [REL_W-1:0] room_busy_q;
  reg signed [REL_W-1:0] rebase_room_q;
  reg [REL_W-1:0] dl_start_less_wire_q;
  reg [REL_W-1:0] upl_tb_q2;
  reg rebase_pending_q;
  reg upl_start_q1;  // the list counts a start one cycle late
  reg upl_open_q1;
  reg open_rebase_q1;
  reg open_wait_q;  // the projection is being rebased for a late ready, selection waits for it
  reg open_wait_q1;
  reg [5:0] stall_acc_q;
  reg signed [REL_W-1:0] xfer_room_now_q;  // rooms after the dispatch, chosen in the next cycle
  reg signed [REL_W-1:0] xfer_room_busy_q;
  reg xfer_now_first_q;
  reg signed [REL_W-1:0] room_init_q;  // projection start of the context
  reg room_fresh_q;  // first cycle with the view, the projection is taken from room_init_q
  reg xfer_q1;

  wire [REL_W-1:0] room_now_next;
  wire [REL_W-1:0] dl_start_less_wire_next;
  wire [REL_W-1:0] rebase_room_next;
  wire [REL_W-1:0] busy_rebase_next;
  wire [REL_W-1:0] busy_stall_next;
  wire [REL_W-1:0] room_init_next;
  wire [REL_W-1:0] open_room_next;
  wire [REL_W-1:0] room_now_after;
  wire [REL_W-1:0] room_busy_after;

  // DEADLINE TERMS
  always @(posedge clk) begin
    ctx_dl_start_q <= ctx_deadline_q - START_LAG_NS;
    ctx_dl_disp_q <= ctx_deadline_q - (START_LAG_NS + DISPATCH_NS);
    room_now_q <= room_now_next;
    upl_tb_q2 <= upl_tb_q;
    // The oldest frame is known cycles before its start, so its wire time is taken off ahead.
    dl_start_less_wire_q <= dl_start_less_wire_next;
  end

  htm_drain_add u_room_now (
      .add_a(ctx_dl_disp_q),
      .add_b(~upl_tb_q),
      .add_cin(1'b1),
      .add_sum(room_now_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_dl_start_less_wire (
      .add_a(ctx_dl_start_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, lst_oldest_wire}),
      .add_cin(1'b1),
      .add_sum(dl_start_less_wire_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_rebase_room (
      .add_a(dl_start_less_wire_q),
      .add_b(~upl_tb_q2),
      .add_cin(1'b1),
      .add_sum(rebase_room_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The pending wire time fits in its PEND_W bits, so the subtract runs over those, and a borrow takes the
  // high bits less one. They are registered a cycle after the rebase room, and the rebase waits two cycles.
  localparam PEND_W = WIRE_W + SEQ_W;
  reg [REL_W-PEND_W-1:0] rebase_high_less_q;
  wire [PEND_W:0] rebase_low;

  always @(posedge clk) begin
    rebase_high_less_q <= rebase_room_q[REL_W-1:PEND_W] - 1'b1;
  end

  htm_drain_add #(
      .WIDTH(PEND_W + 1)
  ) u_busy_rebase (
      .add_a({1'b0, rebase_room_q[PEND_W-1:0]}),
      .add_b(~{1'b0, lst_pend_wire[PEND_W-1:0]}),
      .add_cin(1'b1),
      .add_sum(rebase_low),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign busy_rebase_next = {
    rebase_low[PEND_W] ? rebase_high_less_q : rebase_room_q[REL_W-1:PEND_W], rebase_low[PEND_W-1:0]
  };

  htm_drain_add u_busy_stall (
      .add_a(room_busy_q),
      .add_b(~{{(REL_W - 6) {1'b0}}, stall_acc_q}),
      .add_cin(1'b1),
      .add_sum(busy_stall_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_init (
      .add_a(ctx_dl_start_q),
      .add_b(~ctx_start_q),
      .add_cin(1'b1),
      .add_sum(room_init_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // deadline less the start lag less the timebase, the rebase room for frames that have not started
  htm_drain_add u_open_room (
      .add_a(room_now_q),
      .add_b(DISPATCH_LEAD),
      .add_cin(1'b0),
      .add_sum(open_room_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_now_after (
      .add_a(room_now_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(room_now_after),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_busy_after (
      .add_a(room_busy_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(room_busy_after),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_disp_latest (
      .add_a(ctx_dl_start_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(disp_latest),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A dispatch moves the projection in the cycle after its transfer, when no other dispatch can be picked, so
  // the compare and the subtractors each get a cycle. Selection in that cycle reads the chosen room at once.
  wire signed [REL_W-1:0] room_busy_xfer = xfer_now_first_q ? xfer_room_now_q : xfer_room_busy_q;
  assign room_busy_eff = room_fresh_q ? room_init_q : (xfer_q1 ? room_busy_xfer : room_busy_q);
  wire [5:0] stall_add = stall_acc_q + (upl_stall ? {3'd0, upl_tb_step} : 6'd0);

  // Frames dispatched before the ready were projected from the start of the slot. When the ready comes later,
  // the projection is moved to the timebase plus their wire time, so nothing is dispatched behind a frame that
  // can no longer fit, only to be returned with it.
  // The list's oldest entry trails its count by a cycle, and the rooms trail a new context, so a ready that comes
  // with the load of the next slot would rebase on the last frame of the slot before. No frame of a context is
  // dispatched before its view is in place.
  wire open_rebase = upl_active && upl_open && !upl_open_q1 && lst_oldest_valid && ctx_view_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_busy_q <= {REL_W{1'b0}};
      room_fresh_q <= 1'b0;
      rebase_room_q <= {REL_W{1'b0}};
      rebase_pending_q <= 1'b0;
      upl_start_q1 <= 1'b0;
      upl_open_q1 <= 1'b0;
      open_rebase_q1 <= 1'b0;
      open_wait_q <= 1'b0;
      open_wait_q1 <= 1'b0;
      stall_acc_q <= 6'd0;
      xfer_q1 <= 1'b0;
    end else begin
      if (upl_start) begin
        rebase_room_q <= rebase_room_next;
        rebase_pending_q <= 1'b1;
      end else if (open_rebase) begin
        rebase_room_q <= open_room_next;
        rebase_pending_q <= 1'b1;
        open_wait_q <= 1'b1;
      end
      upl_start_q1 <= upl_start;
      upl_open_q1 <= upl_open;
      open_rebase_q1 <= open_rebase;
      open_wait_q1 <= open_wait_q;
      xfer_q1 <= disp_xfer;
      room_fresh_q <= !ctx_view_ok;
      if (!ctx_view_ok) begin
        stall_acc_q <= 6'd0;
      end else if (room_fresh_q) begin
        room_busy_q <= room_init_q;
        stall_acc_q <= stall_add;
      end else if (disp_xfer) begin
        stall_acc_q <= stall_add;
      end else if (xfer_q1) begin
        room_busy_q <= room_busy_xfer;
        stall_acc_q <= stall_add;
      end else if (rebase_pending_q && !upl_start && !upl_start_q1 && !open_rebase && !open_rebase_q1) begin
        room_busy_q <= busy_rebase_next;
        rebase_pending_q <= 1'b0;
        open_wait_q <= 1'b0;
        stall_acc_q <= 6'd0;
      end else begin
        // A stall reaches the projection a cycle later than its report, which only the fit at dispatch sees.
        room_busy_q <= busy_stall_next;
        stall_acc_q <= upl_stall ? {3'd0, upl_tb_step} : 6'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_room_now_q  <= {REL_W{1'b0}};
      xfer_room_busy_q <= {REL_W{1'b0}};
      xfer_now_first_q <= 1'b0;
    end else if (disp_xfer) begin
      xfer_room_now_q  <= room_now_after;
      xfer_room_busy_q <= room_busy_after;
      xfer_now_first_q <= (room_now_q < room_busy_q);
    end
  end

  // projection starts at the slot start, or now for a late load
  always @(posedge clk) begin
    room_init_q <= room_init_next;
  end

  assign room_hold = open_rebase || open_wait_q || open_wait_q1;

endmodule
