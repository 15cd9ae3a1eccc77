// Admission control: per (port, class) buffer use, dynamic thresholds, headroom and PFC.
module htm_adm (
    clk,
    rst_n,
    ing_adm_chg_valid,
    ing_adm_chg_class,
    ing_adm_chg_sop,
    adm_ing_admit_sop,
    adm_ing_admit_cell,
    adm_ing_lossless,
    ing_adm_ref_valid,
    ing_adm_ref_port,
    ing_adm_ref_class,
    csr_thr_shadow,
    sched_thr_load,
    adm_thr_active,
    csr_pause_quanta,
    pfc_xoff,
    pfc_quanta,
    adm_ev_xoff_rise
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
  localparam NUM_PC = P * NUM_CLASSES;
  localparam REF_N = REF_LANES;
  localparam RCNT_W = $clog2(REF_N + 1);
  localparam SCALE_W = CNT_W + 4;
  localparam TOTAL_W = CNT_W + 1;  // refunds are counted late, so the total may overshoot
  localparam HSUM_W = THR_W + 3;
  localparam RES_W = HSUM_W + 5;
  localparam POOL_W = ((CNT_W > THR_W) ? CNT_W : THR_W) + 1;
  localparam SHIFT_W = POOL_W + 15;
  localparam MARGIN = 4 * NUM_PORTS;
  localparam PCNT_W = $clog2(P + 1);

  input wire clk;
  input wire rst_n;

  // CHARGES
  input wire [P-1:0] ing_adm_chg_valid;
  input wire [P*CLASS_W-1:0] ing_adm_chg_class;
  // The charge is the same for every cell of a frame.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [P-1:0] ing_adm_chg_sop;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [P*NUM_CLASSES-1:0] adm_ing_admit_sop;
  output wire [P*NUM_CLASSES-1:0] adm_ing_admit_cell;
  output wire [NUM_CLASSES-1:0] adm_ing_lossless;

  // REFUNDS
  input wire [REF_N-1:0] ing_adm_ref_valid;
  input wire [REF_N*PORT_W-1:0] ing_adm_ref_port;
  input wire [REF_N*CLASS_W-1:0] ing_adm_ref_class;

  // THRESHOLDS
  input wire [THR_BUS_W-1:0] csr_thr_shadow;
  input wire sched_thr_load;
  output wire [THR_BUS_W-1:0] adm_thr_active;
  input wire [NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;

  // PFC
  output wire [P*NUM_CLASSES-1:0] pfc_xoff;
  output wire [P*NUM_CLASSES*QUANTA_W-1:0] pfc_quanta;
  output reg [P-1:0] adm_ev_xoff_rise;

  // RESET VALUES
  localparam [31:0] RST_XOFF_WORD = RST_XOFF_THR;
  localparam [31:0] RST_XON_WORD = RST_XON_THR;
  localparam [31:0] RST_HEADROOM_WORD = RST_HEADROOM;
  localparam [31:0] RST_FLOOR_WORD = RST_FLOOR;
  localparam [31:0] RST_MIN_WORD = RST_MIN_SHARED;

  function [THR_BUS_W-1:0] thr_reset_value;
    input integer unused;
    integer c;
    begin
      thr_reset_value = {THR_BUS_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        thr_reset_value[c*THR_CLASS_W+THR_LOSSLESS_LSB] = (c == 3) || (c == 4);
        thr_reset_value[c*THR_CLASS_W+THR_XOFF_LSB+:THR_W] = RST_XOFF_WORD[THR_W-1:0];
        thr_reset_value[c*THR_CLASS_W+THR_XON_LSB+:THR_W] = RST_XON_WORD[THR_W-1:0];
        thr_reset_value[c*THR_CLASS_W+THR_ALPHA_LSB+:ALPHA_W] = 4;
        thr_reset_value[c*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W] = RST_HEADROOM_WORD[THR_W-1:0];
      end
      thr_reset_value[THR_FLOOR_LSB+:THR_W] = RST_FLOOR_WORD[THR_W-1:0];
      thr_reset_value[THR_MIN_LSB+:THR_W]   = RST_MIN_WORD[THR_W-1:0];
    end
  endfunction

  localparam [THR_BUS_W-1:0] THR_RESET = thr_reset_value(0);
  localparam [NUM_CLASSES-1:0] THR_RESET_LOSSLESS = 8'b0001_1000;
  localparam RST_RESERVE = NUM_PORTS * 2 * RST_HEADROOM;
  localparam RST_POOL = (RST_RESERVE < NUM_CELLS) ? NUM_CELLS - RST_RESERVE : 0;
  localparam RST_FREE_OK = (RST_POOL >= MARGIN) ? 1 : 0;
  localparam RST_LOW_FLOOR = RST_FREE_OK ? ((RST_POOL < RST_FLOOR) ? 1 : 0) : ((RST_FLOOR != 0) ? 1 : 0);
  localparam [31:0] RST_FREE_WORD = RST_FREE_OK ? RST_POOL : 0;
  localparam [SCALE_W-1:0] RST_THR_SCALED = RST_FREE_WORD[SCALE_W-1:0];  // alpha 4 is a factor of one

  genvar gp, gc, gi;

  // SMALL SUMS
  // Balanced adder tree over up to 64 values of up to 8 bits, six adds deep.
  localparam TREE_N = 64;
  localparam TREE_W = 8;

  function [TREE_W-1:0] tree_sum;
    input [TREE_N*TREE_W-1:0] values;
    reg [TREE_N*TREE_W-1:0] level;
    integer width;
    integer i;
    begin
      level = values;
      for (width = TREE_N / 2; width >= 1; width = width / 2) begin
        for (i = 0; i < width; i = i + 1) begin
          level[i*TREE_W+:TREE_W] = level[2*i*TREE_W+:TREE_W] + level[(2*i+1)*TREE_W+:TREE_W];
        end
      end
      tree_sum = level[TREE_W-1:0];
    end
  endfunction

  // ACTIVE THRESHOLDS
  // The table loads at once for readback. Admission switches to it when the shared pool of
  // the new table is ready, USE_DELAY cycles later, so that no cycle mixes the two tables.
  localparam USE_DELAY = 5;
  localparam WAIT_W = 3;
  localparam CLASS_BUS_W = NUM_CLASSES * THR_CLASS_W;

  reg [THR_BUS_W-1:0] thr_act_q;
  reg [CLASS_BUS_W-1:0] thr_use_q;
  reg [WAIT_W-1:0] use_wait_q;
  wire use_switch = (use_wait_q == 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_act_q  <= THR_RESET;
      thr_use_q  <= THR_RESET[CLASS_BUS_W-1:0];
      use_wait_q <= {WAIT_W{1'b0}};
    end else begin
      if (sched_thr_load) begin
        thr_act_q  <= csr_thr_shadow;
        use_wait_q <= USE_DELAY[WAIT_W-1:0];
      end else if (use_wait_q != {WAIT_W{1'b0}}) begin
        use_wait_q <= use_wait_q - 1'b1;
      end
      if (use_switch) begin
        thr_use_q <= thr_act_q[CLASS_BUS_W-1:0];
      end
    end
  end

  assign adm_thr_active = thr_act_q;

  wire [        NUM_CLASSES-1:0] thr_lossless;
  wire [  NUM_CLASSES*THR_W-1:0] thr_xoff;
  wire [  NUM_CLASSES*THR_W-1:0] thr_xon;
  wire [NUM_CLASSES*ALPHA_W-1:0] thr_alpha;
  wire [  NUM_CLASSES*THR_W-1:0] thr_headroom;
  wire [        NUM_CLASSES-1:0] act_lossless;
  wire [  NUM_CLASSES*THR_W-1:0] act_headroom;

  generate
    for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_thr_fields
      assign thr_lossless[gc] = thr_use_q[gc*THR_CLASS_W+THR_LOSSLESS_LSB];
      assign thr_xoff[gc*THR_W+:THR_W] = thr_use_q[gc*THR_CLASS_W+THR_XOFF_LSB+:THR_W];
      assign thr_xon[gc*THR_W+:THR_W] = thr_use_q[gc*THR_CLASS_W+THR_XON_LSB+:THR_W];
      assign thr_alpha[gc*ALPHA_W+:ALPHA_W] = thr_use_q[gc*THR_CLASS_W+THR_ALPHA_LSB+:ALPHA_W];
      assign thr_headroom[gc*THR_W+:THR_W] = thr_use_q[gc*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W];
      assign act_lossless[gc] = thr_act_q[gc*THR_CLASS_W+THR_LOSSLESS_LSB];
      assign act_headroom[gc*THR_W+:THR_W] = thr_act_q[gc*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W];
    end
  endgenerate

  assign adm_ing_lossless = thr_lossless;

  // SHARED POOL
  // Reservations of the active table, one add per stage.
  localparam DIFF_W = RES_W + 2;
  localparam [31:0] CELLS_WORD = NUM_CELLS;
  localparam [31:0] CELLS_LESS_MARGIN_WORD = NUM_CELLS - MARGIN;
  localparam [31:0] PORTS_WORD = NUM_PORTS;
  localparam [31:0] RST_POOL_WORD = RST_POOL;
  localparam [31:0] RST_RESERVE_WORD = RST_RESERVE;
  localparam [31:0] RST_MARGIN_WORD = RST_FREE_OK ? RST_POOL - MARGIN : 0;
  localparam RST_FLOOR_OK = (RST_POOL >= RST_FLOOR) ? 1 : 0;
  localparam [31:0] RST_POOL_FLOOR_WORD = RST_FLOOR_OK ? RST_POOL - RST_FLOOR : 0;

  reg [HSUM_W-1:0] res_pair_p1[0:3];
  reg [HSUM_W-1:0] res_quad_p2[0:1];
  reg [HSUM_W-1:0] res_sum_p3;
  reg [RES_W-1:0] res_total_p4;
  wire [HSUM_W-1:0] res_masked[0:NUM_CLASSES-1];
  integer k;

  generate
    for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_res_mask
      assign res_masked[gc] = act_lossless[gc] ? {3'b000, act_headroom[gc*THR_W+:THR_W]} : {HSUM_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < 4; k = k + 1) begin
        res_pair_p1[k] <= ((k == 1) || (k == 2)) ? RST_HEADROOM_WORD[HSUM_W-1:0] : {HSUM_W{1'b0}};
      end
      res_quad_p2[0] <= RST_HEADROOM_WORD[HSUM_W-1:0];
      res_quad_p2[1] <= RST_HEADROOM_WORD[HSUM_W-1:0];
      res_sum_p3     <= RST_HEADROOM_WORD[HSUM_W-1:0] << 1;
      res_total_p4   <= RST_RESERVE_WORD[RES_W-1:0];
    end else begin
      for (k = 0; k < 4; k = k + 1) begin
        res_pair_p1[k] <= res_masked[2*k] + res_masked[2*k+1];
      end
      res_quad_p2[0] <= res_pair_p1[0] + res_pair_p1[1];
      res_quad_p2[1] <= res_pair_p1[2] + res_pair_p1[3];
      res_sum_p3     <= res_quad_p2[0] + res_quad_p2[1];
      res_total_p4   <= {{(RES_W - HSUM_W) {1'b0}}, res_sum_p3} * PORTS_WORD[RES_W-1:0];
    end
  end

  wire [DIFF_W-1:0] reserve_wide = {2'b00, res_total_p4};
  wire [DIFF_W-1:0] floor_wide = {{(DIFF_W - THR_W) {1'b0}}, thr_act_q[THR_FLOOR_LSB+:THR_W]};
  wire [DIFF_W-1:0] pool_diff = CELLS_WORD[DIFF_W-1:0] - reserve_wide;
  wire [DIFF_W-1:0] margin_diff = CELLS_LESS_MARGIN_WORD[DIFF_W-1:0] - reserve_wide;
  wire [DIFF_W-1:0] floor_diff = CELLS_WORD[DIFF_W-1:0] - reserve_wide - floor_wide;

  reg [POOL_W-1:0] pool_q;
  reg [POOL_W-1:0] pool_margin_q;
  reg pool_margin_ok_q;
  reg [POOL_W-1:0] pool_floor_q;
  reg pool_floor_ok_q;
  reg pool_floor_nz_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q           <= RST_POOL_WORD[POOL_W-1:0];
      pool_margin_q    <= RST_MARGIN_WORD[POOL_W-1:0];
      pool_margin_ok_q <= (RST_FREE_OK != 0);
      pool_floor_q     <= RST_POOL_FLOOR_WORD[POOL_W-1:0];
      pool_floor_ok_q  <= (RST_FLOOR_OK != 0);
      pool_floor_nz_q  <= (RST_FLOOR != 0);
    end else if (use_switch) begin
      pool_q           <= pool_diff[DIFF_W-1] ? {POOL_W{1'b0}} : pool_diff[POOL_W-1:0];
      pool_margin_q    <= margin_diff[POOL_W-1:0];
      pool_margin_ok_q <= !margin_diff[DIFF_W-1];
      pool_floor_q     <= floor_diff[POOL_W-1:0];
      pool_floor_ok_q  <= !floor_diff[DIFF_W-1];
      pool_floor_nz_q  <= (thr_act_q[THR_FLOOR_LSB+:THR_W] != {THR_W{1'b0}});
    end
  end

  // The counters see the lossless flags one cycle after a switch, together with their compares.
  reg [NUM_CLASSES-1:0] lossless_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_s2 <= THR_RESET_LOSSLESS;
    end else begin
      lossless_s2 <= thr_lossless;
    end
  end

  // REFUND STAGING
  reg [REF_N-1:0] ref_valid_r1;
  reg [REF_N*PORT_W-1:0] ref_port_r1;
  reg [REF_N*CLASS_W-1:0] ref_class_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_r1 <= {REF_N{1'b0}};
    end else begin
      ref_valid_r1 <= ing_adm_ref_valid;
    end
  end

  always @(posedge clk) begin
    ref_port_r1  <= ing_adm_ref_port;
    ref_class_r1 <= ing_adm_ref_class;
  end

  // REFUNDS PER COUNTER
  reg [NUM_PC*RCNT_W-1:0] ref_count_r2;

  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_ref_port
      for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_ref_class
        wire [REF_N-1:0] hit;
        for (gi = 0; gi < REF_N; gi = gi + 1) begin : g_hit
          assign hit[gi] = ref_valid_r1[gi] &&
              (ref_port_r1[gi*PORT_W+:PORT_W] == gp) &&
              (ref_class_r1[gi*CLASS_W+:CLASS_W] == gc);
        end

        reg [TREE_N*TREE_W-1:0] hit_values;
        /* verilator lint_off UNUSEDSIGNAL */
        reg [TREE_W-1:0] hit_count;  // at most REF_LANES
        /* verilator lint_on UNUSEDSIGNAL */
        integer h;
        always @(*) begin
          hit_values = {(TREE_N * TREE_W) {1'b0}};
          for (h = 0; h < REF_N; h = h + 1) begin
            hit_values[h*TREE_W] = hit[h];
          end
          hit_count = tree_sum(hit_values);
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ref_count_r2[(gp*NUM_CLASSES+gc)*RCNT_W+:RCNT_W] <= {RCNT_W{1'b0}};
          end else begin
            ref_count_r2[(gp*NUM_CLASSES+gc)*RCNT_W+:RCNT_W] <= hit_count[RCNT_W-1:0];
          end
        end
      end
    end
  endgenerate

  // FREE SHARED POOL FLAGS
  reg [TOTAL_W-1:0] total_shared_q;
  reg free_ok_s2;
  reg low_floor_s2;
  reg [NUM_CLASSES*SCALE_W-1:0] thr_scaled_s2;

  wire [POOL_W-1:0] total_wide = {{(POOL_W - TOTAL_W) {1'b0}}, total_shared_q};
  wire free_ok_next = pool_margin_ok_q && (total_wide <= pool_margin_q);
  wire [POOL_W-1:0] free_raw = pool_q - total_wide;
  wire [SHIFT_W-1:0] free_wide = free_ok_next ? {{(SHIFT_W - POOL_W) {1'b0}}, free_raw} : {SHIFT_W{1'b0}};
  wire low_floor_next = free_ok_next ? (!pool_floor_ok_q || (total_wide > pool_floor_q)) : pool_floor_nz_q;

  generate
    for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_scale
      wire [SHIFT_W-1:0] shifted = free_wide << thr_alpha[gc*ALPHA_W+:ALPHA_W];
      wire overflow = |shifted[SHIFT_W-1:SCALE_W];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          thr_scaled_s2[gc*SCALE_W+:SCALE_W] <= RST_THR_SCALED;
        end else begin
          thr_scaled_s2[gc*SCALE_W+:SCALE_W] <= overflow ? {SCALE_W{1'b1}} : shifted[SCALE_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ok_s2   <= RST_FREE_OK;
      low_floor_s2 <= RST_LOW_FLOOR;
    end else begin
      free_ok_s2   <= free_ok_next;
      low_floor_s2 <= low_floor_next;
    end
  end

  // COUNTERS
  wire [NUM_PC-1:0] cnt_chg_shared;
  wire [NUM_PC*RCNT_W-1:0] cnt_take_shared;
  wire [NUM_PC-1:0] cnt_xoff_rise;
  wire [NUM_PC-1:0] cnt_admit_sop;
  wire [NUM_PC-1:0] cnt_admit_cell;
  wire [NUM_PC-1:0] cnt_xoff;
  wire [NUM_PC*QUANTA_W-1:0] cnt_quanta;

  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_class
        localparam IDX = gp * NUM_CLASSES + gc;
        htm_adm_cnt #(
            .NUM_PORTS   (NUM_PORTS),
            .NUM_DESTS   (NUM_DESTS),
            .NUM_CELLS   (NUM_CELLS),
            .NUM_BANKS   (NUM_BANKS),
            .RST_LOSSLESS((gc == 3) || (gc == 4)),
            .RST_FREE_OK (RST_FREE_OK)
        ) u_cnt (
            .clk(clk),
            .rst_n(rst_n),
            .cnt_chg_valid(ing_adm_chg_valid[gp] && (ing_adm_chg_class[gp*CLASS_W+:CLASS_W] == gc)),
            .cnt_ref_count(ref_count_r2[IDX*RCNT_W+:RCNT_W]),
            .cnt_lossless(lossless_s2[gc]),
            .cnt_xoff_thr(thr_xoff[gc*THR_W+:THR_W]),
            .cnt_xon_thr(thr_xon[gc*THR_W+:THR_W]),
            .cnt_headroom(thr_headroom[gc*THR_W+:THR_W]),
            .cnt_thr_scaled(thr_scaled_s2[gc*SCALE_W+:SCALE_W]),
            .cnt_free_ok(free_ok_s2),
            .cnt_low_floor(low_floor_s2),
            .cnt_pause_quanta(csr_pause_quanta[gc*QUANTA_W+:QUANTA_W]),
            .cnt_chg_shared(cnt_chg_shared[IDX]),
            .cnt_take_shared(cnt_take_shared[IDX*RCNT_W+:RCNT_W]),
            .cnt_admit_sop(cnt_admit_sop[IDX]),
            .cnt_admit_cell(cnt_admit_cell[IDX]),
            .cnt_xoff(cnt_xoff[IDX]),
            .cnt_xoff_rise(cnt_xoff_rise[IDX]),
            .cnt_quanta(cnt_quanta[IDX*QUANTA_W+:QUANTA_W])
        );
      end
    end
  endgenerate

  assign adm_ing_admit_sop = cnt_admit_sop;
  assign adm_ing_admit_cell = cnt_admit_cell;
  assign pfc_xoff = cnt_xoff;
  assign pfc_quanta = cnt_quanta;

  // XOFF EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ev_xoff_rise <= {P{1'b0}};
    end else begin
      for (k = 0; k < P; k = k + 1) begin
        adm_ev_xoff_rise[k] <= |cnt_xoff_rise[k*NUM_CLASSES+:NUM_CLASSES];
      end
    end
  end

  // SHARED TOTAL
  // Charges enter the total at once. Refunds arrive two cycles later through the sum below,
  // which only makes the free pool look smaller for those cycles.
  reg [RCNT_W-1:0] take_port_t1[0:P-1];
  reg [RCNT_W-1:0] take_total_t2;
  reg [PCNT_W-1:0] chg_shared_count;
  reg [RCNT_W-1:0] take_port_sum[0:P-1];
  reg [RCNT_W-1:0] take_total_sum;
  reg [TREE_N*TREE_W-1:0] chg_values;
  reg [TREE_N*TREE_W-1:0] take_values;
  reg [TREE_N*TREE_W-1:0] port_values;
  // The tree is eight bits wide, and these sums never need more than their own width.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TREE_W-1:0] chg_tree;
  reg [TREE_W-1:0] take_tree;
  reg [TREE_W-1:0] total_tree;
  /* verilator lint_on UNUSEDSIGNAL */
  integer c;

  always @(*) begin
    chg_values = {(TREE_N * TREE_W) {1'b0}};
    for (k = 0; k < P; k = k + 1) begin
      chg_values[k*TREE_W] = |cnt_chg_shared[k*NUM_CLASSES+:NUM_CLASSES];
    end
    chg_tree = tree_sum(chg_values);
    chg_shared_count = chg_tree[PCNT_W-1:0];
  end

  always @(*) begin
    for (k = 0; k < P; k = k + 1) begin
      take_values = {(TREE_N * TREE_W) {1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        take_values[c*TREE_W+:RCNT_W] = cnt_take_shared[(k*NUM_CLASSES+c)*RCNT_W+:RCNT_W];
      end
      take_tree = tree_sum(take_values);
      take_port_sum[k] = take_tree[RCNT_W-1:0];
    end
    port_values = {(TREE_N * TREE_W) {1'b0}};
    for (k = 0; k < P; k = k + 1) begin
      port_values[k*TREE_W+:RCNT_W] = take_port_t1[k];
    end
    total_tree = tree_sum(port_values);
    take_total_sum = total_tree[RCNT_W-1:0];
  end

  // The charges come from the ingress late in the cycle, so the refunds are
  // taken off the total first and the charges are added as a short low sum
  // that selects between the upper bits and the upper bits plus one.
  localparam LOW_W = PCNT_W;
  wire [TOTAL_W-1:0] total_less_take = total_shared_q -
      {{(TOTAL_W - RCNT_W) {1'b0}}, take_total_t2};
  wire [TOTAL_W-LOW_W-1:0] total_high = total_less_take[TOTAL_W-1:LOW_W];
  wire [TOTAL_W-LOW_W-1:0] total_high_up = total_high + 1'b1;
  wire [LOW_W:0] total_low = {1'b0, total_less_take[LOW_W-1:0]} + {1'b0, chg_shared_count};
  wire [TOTAL_W-1:0] total_next = {
    total_low[LOW_W] ? total_high_up : total_high, total_low[LOW_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < P; k = k + 1) begin
        take_port_t1[k] <= {RCNT_W{1'b0}};
      end
      take_total_t2  <= {RCNT_W{1'b0}};
      total_shared_q <= {TOTAL_W{1'b0}};
    end else begin
      for (k = 0; k < P; k = k + 1) begin
        take_port_t1[k] <= take_port_sum[k];
      end
      take_total_t2  <= take_total_sum;
      total_shared_q <= total_next;
    end
  end

endmodule
