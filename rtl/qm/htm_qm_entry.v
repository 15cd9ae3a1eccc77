// One VOQ of the queue table and its same-cycle update chain.
module htm_qm_entry (
    clk,
    rst_n,
    now_stamp,
    ret_hit,
    ret_desc,
    disp_hit,
    rst_hit,
    rst_desc,
    enq_hit,
    enq_desc,
    ent_head_valid,
    ent_next_valid,
    ent_next_ready,
    ent_more,
    ent_head,
    ent_next,
    ent_tail,
    ent_pretail,
    ent_stamp
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam ENQ_LANES = (NUM_PORTS + 1) / 2;
  localparam DISP_LANES = NUM_OUTPUTS;

  input wire clk;
  input wire rst_n;
  input wire [STAMP_W-1:0] now_stamp;

  // FETCH RETURNS, ONE PER OUTPUT
  input wire [NUM_OUTPUTS-1:0] ret_hit;
  input wire [NUM_OUTPUTS*DESC_W-1:0] ret_desc;

  // OPERATIONS OF THIS CYCLE ON THIS VOQ
  input wire [DISP_LANES-1:0] disp_hit;
  input wire rst_hit;
  input wire [DESC_W-1:0] rst_desc;
  input wire [ENQ_LANES-1:0] enq_hit;
  input wire [ENQ_LANES*DESC_W-1:0] enq_desc;

  // STATE
  output wire ent_head_valid;
  output wire ent_next_valid;
  output wire ent_next_ready;
  output wire ent_more;
  output wire [DESC_W-1:0] ent_head;
  output wire [DESC_W-1:0] ent_next;
  output wire [CELL_W-1:0] ent_tail;
  output wire [CELL_W-1:0] ent_pretail;
  output wire [STAMP_W-1:0] ent_stamp;

  reg ent_hv_q;  // a head frame exists, its descriptor in ent_head_q
  reg ent_nv_q;  // a frame stands behind the head
  reg ent_nr_q;  // its descriptor is in ent_next_q
  reg [DESC_W-1:0] ent_head_q;
  reg [DESC_W-1:0] ent_next_q;
  reg [CELL_W-1:0] ent_tail_q;
  reg [CELL_W-1:0] ent_pretail_q;  // first cell of the frame ahead of the tail
  reg [STAMP_W-1:0] ent_stamp_q;

  // THIRD FRAME
  // With a frame behind the head, a third frame is queued exactly when the head is not the
  // tail's predecessor. Both operands are flops, so a dequeue learns whether to fetch without
  // waiting for a descriptor returning in the same cycle.
  wire ent_third = ent_nv_q && (ent_head_q[DESC_FIRST_LSB+:CELL_W] != ent_pretail_q);

  // FETCH RETURN
  reg [DESC_W-1:0] ent_ret_desc;
  integer i;

  always @* begin
    ent_ret_desc = {DESC_W{1'b0}};
    for (i = 0; i < NUM_OUTPUTS; i = i + 1) begin
      if (ret_hit[i]) begin
        ent_ret_desc = ent_ret_desc | ret_desc[i*DESC_W+:DESC_W];
      end
    end
  end

  // A fetch returns at the latest in the cycle of the output's next dispatch, because that
  // dispatch waits for the fetch's bank grant. The head is therefore always held, and a return
  // fills the slot behind it. A waiting slot takes the return bus every cycle and only its
  // ready flag waits for the hit.
  wire [DESC_W-1:0] ent_next_r = ent_nr_q ? ent_next_q : ent_ret_desc;
  wire ent_nr_r = ent_nr_q || (ent_nv_q && (|ret_hit));

  // UPDATE CHAIN
  // Order within a cycle: fetch return, dequeue, restore, enqueues in port order.
  reg ent_hv_d;
  reg ent_nv_d;
  reg ent_nr_d;
  reg [DESC_W-1:0] ent_head_d;
  reg [DESC_W-1:0] ent_next_d;
  reg [CELL_W-1:0] ent_tail_d;
  reg [CELL_W-1:0] ent_pretail_d;
  reg [STAMP_W-1:0] ent_stamp_d;

  always @* begin
    ent_hv_d      = ent_hv_q;
    ent_nv_d      = ent_nv_q;
    ent_nr_d      = ent_nr_r;
    ent_head_d    = ent_head_q;
    ent_next_d    = ent_next_r;
    ent_tail_d    = ent_tail_q;
    ent_pretail_d = ent_pretail_q;
    ent_stamp_d   = ent_stamp_q;

    // dequeue
    if ((|disp_hit) && ent_hv_d) begin
      ent_stamp_d = now_stamp;
      if (ent_nv_d) begin
        ent_head_d = ent_next_r;
        ent_nv_d   = ent_third;
        ent_nr_d   = 1'b0;
      end else begin
        ent_hv_d = 1'b0;
      end
    end

    // restore
    if (rst_hit) begin
      if (ent_hv_d) begin
        if (!ent_nv_d) begin
          ent_pretail_d = rst_desc[DESC_FIRST_LSB+:CELL_W];
        end
        ent_next_d = ent_head_d;
        ent_nr_d   = 1'b1;
        ent_nv_d   = 1'b1;
      end else begin
        ent_hv_d    = 1'b1;
        ent_nv_d    = 1'b0;
        ent_tail_d  = rst_desc[DESC_FIRST_LSB+:CELL_W];
        ent_stamp_d = now_stamp;
      end
      ent_head_d = rst_desc;
    end

    // enqueues
    for (i = 0; i < ENQ_LANES; i = i + 1) begin
      if (enq_hit[i]) begin
        if (!ent_hv_d) begin
          ent_hv_d    = 1'b1;
          ent_nv_d    = 1'b0;
          ent_head_d  = enq_desc[i*DESC_W+:DESC_W];
          ent_stamp_d = now_stamp;
        end else begin
          if (!ent_nv_d) begin
            ent_nv_d   = 1'b1;
            ent_nr_d   = 1'b1;
            ent_next_d = enq_desc[i*DESC_W+:DESC_W];
          end
          ent_pretail_d = ent_tail_d;
        end
        ent_tail_d = enq_desc[i*DESC_W+DESC_FIRST_LSB+:CELL_W];
      end
    end
  end

  // FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_hv_q <= 1'b0;
      ent_nv_q <= 1'b0;
      ent_nr_q <= 1'b0;
    end else begin
      ent_hv_q <= ent_hv_d;
      ent_nv_q <= ent_nv_d;
      ent_nr_q <= ent_nr_d;
    end
  end

  // DESCRIPTORS AND STAMP
  always @(posedge clk) begin
    ent_head_q    <= ent_head_d;
    ent_next_q    <= ent_next_d;
    ent_tail_q    <= ent_tail_d;
    ent_pretail_q <= ent_pretail_d;
    ent_stamp_q   <= ent_stamp_d;
  end

  assign ent_head_valid = ent_hv_q;
  assign ent_next_valid = ent_nv_q;
  assign ent_next_ready = ent_nr_q;
  assign ent_more       = ent_third;
  assign ent_head       = ent_head_q;
  assign ent_next       = ent_next_q;
  assign ent_tail       = ent_tail_q;
  assign ent_pretail    = ent_pretail_q;
  assign ent_stamp      = ent_stamp_q;

endmodule
