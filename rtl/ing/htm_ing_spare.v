// Spare-pair match: pairs of idle owners and low pairs passed over are lent to ports that need one.
module htm_ing_spare (
    clk,
    rst_n,
    spare_pred_busy,
    spare_pred_idle,
    spare_pred_lossy,
    spare_pred_shallow,
    spare_bank_avail,
    spare_bank_hold,
    spare_bank_above,
    spare_pair_low,
    spare_closed,
    spare_passed,
    spare_borrow_oh,
    spare_borrow_pair
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam POS_W = (P > 1) ? $clog2(P) : 1;
  localparam integer POS_LAST_NUM = P - 1;
  localparam [POS_W-1:0] POS_LAST = POS_LAST_NUM[POS_W-1:0];
  // The match in cycle t serves the decision of cycle t + 1, in which port 0
  // owns pair t + 2.
  localparam [NUM_PAIRS-1:0] BASE_RESET = {{(NUM_PAIRS - 1) {1'b0}}, 1'b1} << (2 % NUM_PAIRS);

  input wire clk;
  input wire rst_n;

  input wire [P-1:0] spare_pred_busy;  // a cell may wait at the head
  input wire [P-1:0] spare_pred_idle;  // no cell can reach the head in time
  input wire [P-1:0] spare_pred_lossy;
  input wire [P-1:0] spare_pred_shallow;  // the cell FIFO is below the steering level
  input wire [NUM_BANKS-1:0] spare_bank_avail;
  input wire [NUM_BANKS-1:0] spare_bank_hold;
  input wire [NUM_BANKS-1:0] spare_bank_above;
  input wire [NUM_PAIRS-1:0] spare_pair_low;

  output reg [P-1:0] spare_closed;  // the owner may not use its pair, lent or passed over
  output reg [P-1:0] spare_passed;  // the owner passes its low pair over
  output reg [P*NUM_PAIRS-1:0] spare_borrow_oh;
  output reg [P*PAIR_W-1:0] spare_borrow_pair;

  // STATUS REGISTER
  reg [P-1:0] busy_q;
  reg [P-1:0] idle_q;
  reg [P-1:0] lossy_q;
  reg [P-1:0] shallow_q;
  reg [NUM_BANKS-1:0] ok_q;
  reg [NUM_BANKS-1:0] above_q;
  reg [NUM_PAIRS-1:0] low_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= {P{1'b0}};
      idle_q    <= {P{1'b0}};
      lossy_q   <= {P{1'b0}};
      shallow_q <= {P{1'b0}};
      ok_q      <= {NUM_BANKS{1'b0}};
      above_q   <= {NUM_BANKS{1'b0}};
      low_q     <= {NUM_PAIRS{1'b0}};
    end else begin
      busy_q    <= spare_pred_busy;
      idle_q    <= spare_pred_idle;
      lossy_q   <= spare_pred_lossy;
      shallow_q <= spare_pred_shallow;
      ok_q      <= spare_bank_avail & ~spare_bank_hold;
      above_q   <= spare_bank_above;
      low_q     <= spare_pair_low;
    end
  end

  // ROTATION
  reg [NUM_PAIRS-1:0] base_oh_q;  // pair of port 0 in the decision served

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_oh_q <= BASE_RESET;
    end else begin
      base_oh_q <= {base_oh_q[NUM_PAIRS-2:0], base_oh_q[NUM_PAIRS-1]};
    end
  end

  // First set bit in cyclic order from the rotating position, with the
  // prefix OR as a tree.
  function [P-1:0] lowest;
    input [P-1:0] bits;
    reg [P-1:0] below;
    integer d;
    begin
      below = bits;
      for (d = 1; d < P; d = d * 2) begin
        below = below | (below << d);
      end
      lowest = bits & ~(below << 1);
    end
  endfunction

  function [P-1:0] first_cyclic;
    input [P-1:0] req;
    input [P-1:0] mask;
    begin
      first_cyclic = (|(req & mask)) ? lowest(req & mask) : lowest(req);
    end
  endfunction

  // PAIR STATUS BY OWNER
  reg [NUM_PAIRS-1:0] pair_any;
  reg [NUM_PAIRS-1:0] pair_lossy;
  reg [P*NUM_PAIRS-1:0] owner_oh;
  reg [P-1:0] owner_any;
  reg [P-1:0] owner_lossy;
  reg [P-1:0] owner_low;
  integer q;
  integer o;

  always @(*) begin
    for (q = 0; q < NUM_PAIRS; q = q + 1) begin
      pair_any[q]   = ok_q[2*q] || ok_q[2*q+1];
      pair_lossy[q] = (ok_q[2*q] && above_q[2*q]) || (ok_q[2*q+1] && above_q[2*q+1]);
    end
    for (o = 0; o < P; o = o + 1) begin
      owner_oh[o*NUM_PAIRS+:NUM_PAIRS] = (base_oh_q << (o % NUM_PAIRS)) |
          (base_oh_q >> ((NUM_PAIRS - (o % NUM_PAIRS)) % NUM_PAIRS));
      owner_any[o] = |(pair_any & owner_oh[o*NUM_PAIRS+:NUM_PAIRS]);
      owner_lossy[o] = |(pair_lossy & owner_oh[o*NUM_PAIRS+:NUM_PAIRS]);
      owner_low[o] = |(low_q & owner_oh[o*NUM_PAIRS+:NUM_PAIRS]);
    end
  end

  // REQUESTS
  // A busy owner whose pair is low passes it over while its FIFO is shallow,
  // and its cell waits for a pair that is not low. With every port busy
  // nothing would be lent otherwise, and the emptier pairs would go on taking
  // cells as fast as the rest. A port whose pair is low asks only for pairs
  // that are not.
  wire [P-1:0] own_usable = (lossy_q & owner_lossy) | (~lossy_q & owner_any);
  wire [P-1:0] pass = busy_q & shallow_q & owner_low;
  wire [P-1:0] steer = own_usable & owner_low & shallow_q;
  wire [P-1:0] needy = busy_q & (~own_usable | steer);
  wire [P-1:0] spare = idle_q | pass;

  reg [P*P-1:0] req;  // [o*P + n], port n asks for the pair of port o
  integer n;

  always @(*) begin
    for (o = 0; o < P; o = o + 1) begin
      for (n = 0; n < P; n = n + 1) begin
        req[o*P+n] = (o != n) && spare[o] && needy[n] && (!steer[n] || !owner_low[o]) &&
            (lossy_q[n] ? owner_lossy[o] : owner_any[o]);
      end
    end
  end

  // GRANT AND ACCEPT
  // Round-robin pointers as in one pass of iSLIP: the pair of owner o grants
  // from its pointer, port n accepts from its own, and both move one past the
  // other side of an accepted grant. A pointer that moved only with time
  // would alias with periodic traffic and serve the same port every time.
  reg [P*POS_W-1:0] grant_ptr_q;  // per owner
  reg [P*POS_W-1:0] accept_ptr_q;  // per borrower
  reg [P*P-1:0] grant;  // [o*P + n]
  reg [P*P-1:0] grant_t;  // [n*P + o]
  reg [P*P-1:0] accept;  // [n*P + o]

  always @(*) begin
    for (o = 0; o < P; o = o + 1) begin
      grant[o*P+:P] = first_cyclic(req[o*P+:P], {P{1'b1}} << grant_ptr_q[o*POS_W+:POS_W]);
    end
    for (n = 0; n < P; n = n + 1) begin
      for (o = 0; o < P; o = o + 1) begin
        grant_t[n*P+o] = grant[o*P+n];
      end
      accept[n*P+:P] = first_cyclic(grant_t[n*P+:P], {P{1'b1}} << accept_ptr_q[n*POS_W+:POS_W]);
    end
  end

  // The pointer one past an index, over P values.
  function [POS_W-1:0] next_pos;
    input [POS_W-1:0] index;
    begin
      next_pos = (index == POS_LAST) ? {POS_W{1'b0}} : index + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr_q  <= {(P * POS_W) {1'b0}};
      accept_ptr_q <= {(P * POS_W) {1'b0}};
    end else begin
      for (n = 0; n < P; n = n + 1) begin
        for (o = 0; o < P; o = o + 1) begin
          if (accept[n*P+o]) begin
            grant_ptr_q[o*POS_W+:POS_W]  <= next_pos(n[POS_W-1:0]);
            accept_ptr_q[n*POS_W+:POS_W] <= next_pos(o[POS_W-1:0]);
          end
        end
      end
    end
  end

  // RESULT
  // The passes join the OR of the accepts as early inputs.
  reg [P-1:0] closed;
  reg [P*NUM_PAIRS-1:0] borrow_oh;
  reg [P*PAIR_W-1:0] borrow_pair;
  integer k;

  always @(*) begin
    closed = pass;
    borrow_oh = {(P * NUM_PAIRS) {1'b0}};
    borrow_pair = {(P * PAIR_W) {1'b0}};
    for (n = 0; n < P; n = n + 1) begin
      for (o = 0; o < P; o = o + 1) begin
        if (accept[n*P+o]) begin
          closed[o] = 1'b1;
          borrow_oh[n*NUM_PAIRS+:NUM_PAIRS] = borrow_oh[n*NUM_PAIRS+:NUM_PAIRS] |
              owner_oh[o*NUM_PAIRS+:NUM_PAIRS];
        end
      end
      for (k = 0; k < NUM_PAIRS; k = k + 1) begin
        if (borrow_oh[n*NUM_PAIRS+k]) begin
          borrow_pair[n*PAIR_W+:PAIR_W] = borrow_pair[n*PAIR_W+:PAIR_W] | k[PAIR_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_closed      <= {P{1'b0}};
      spare_passed      <= {P{1'b0}};
      spare_borrow_oh   <= {(P * NUM_PAIRS) {1'b0}};
      spare_borrow_pair <= {(P * PAIR_W) {1'b0}};
    end else begin
      spare_closed      <= closed;
      spare_passed      <= pass;
      spare_borrow_oh   <= borrow_oh;
      spare_borrow_pair <= borrow_pair;
    end
  end

endmodule
