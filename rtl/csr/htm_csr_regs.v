// Plain registers, schedule and threshold shadows, and the read view of the plain groups.
module htm_csr_regs (
    clk,
    rst_n,
    setup_thr,
    setup_glb,
    setup_class,
    setup_cls_reg,
    wr_glb,
    wr_cls,
    wr_thr,
    acc_glb,
    acc_class,
    acc_cls_reg,
    wr_word,
    csr_commit_pending,
    err_status,
    err_enable,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_thr_shadow,
    csr_tpb,
    csr_overhead,
    csr_preselect_ns,
    csr_handback_ns,
    csr_lossy_floor,
    csr_prio,
    csr_quantum,
    csr_starve_ns,
    csr_pause_quanta,
    sched_act_num_slots,
    sched_act_epoch,
    sched_act_guard,
    adm_thr_active,
    sched_running,
    sched_slot,
    ing_free_count,
    regs_rd_glb,
    regs_rd_cls,
    regs_rd_thr
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  `include "htm_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam NSLOT_W = 7;
  localparam TPB_W = 24;
  localparam OVH_W = 8;
  localparam LEAD_W = 16;

  // RESET VALUES
  localparam [WORD_W-1:0] ID_VALUE = 32'h4854_4D31;
  localparam [NS_W-1:0] RST_GUARD = 100;
  localparam [TPB_W-1:0] RST_TPB = 5243;
  localparam [OVH_W-1:0] RST_OVERHEAD = 20;
  localparam [LEAD_W-1:0] RST_PRESELECT = 256;
  localparam [LEAD_W-1:0] RST_HANDBACK = 1024;
  localparam [QUANTUM_W-1:0] RST_QUANTUM = 9216;
  localparam [QUANTA_W-1:0] RST_PAUSE = 16'hFFFF;
  localparam [31:0] RST_XOFF_WORD = RST_XOFF_THR;
  localparam [31:0] RST_XON_WORD = RST_XON_THR;
  localparam [31:0] RST_HEADROOM_WORD = RST_HEADROOM;
  localparam [31:0] RST_FLOOR_WORD = RST_FLOOR;
  localparam [31:0] RST_MIN_WORD = RST_MIN_SHARED;
  localparam [31:0] CFG_PORTS = NUM_PORTS;
  localparam [31:0] CFG_DESTS = NUM_DESTS - 1;
  localparam [31:0] CFG_CELLS_LOG2 = CELL_W;
  localparam [31:0] CFG_BANKS = NUM_BANKS;
  localparam [WORD_W-1:0] CONFIG_VALUE = {
    6'd0, CFG_BANKS[5:0], CFG_CELLS_LOG2[3:0], CFG_DESTS[7:0], 3'd0, CFG_PORTS[4:0]
  };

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

  input wire clk;
  input wire rst_n;

  // SETUP-PHASE ADDRESS
  input wire setup_thr;  // threshold shadow rather than the active copy
  input wire [5:0] setup_glb;
  input wire [CLASS_W-1:0] setup_class;
  input wire [2:0] setup_cls_reg;

  // ACCESS-PHASE WRITE
  input wire wr_glb;
  input wire wr_cls;
  input wire wr_thr;
  input wire [5:0] acc_glb;
  input wire [CLASS_W-1:0] acc_class;
  input wire [2:0] acc_cls_reg;
  input wire [WORD_W-1:0] wr_word;  // write data merged into the word read in the setup phase

  // REGISTERS KEPT OUTSIDE
  input wire [2:0] csr_commit_pending;
  input wire [WORD_W-1:0] err_status;
  input wire [WORD_W-1:0] err_enable;

  // SHADOWS AND PLAIN REGISTERS
  output reg [NSLOT_W-1:0] csr_num_slots_shadow;
  output reg [TIME_W-1:0] csr_epoch_shadow;
  output reg [NS_W-1:0] csr_guard_shadow;
  output reg [THR_BUS_W-1:0] csr_thr_shadow;
  output reg [TPB_W-1:0] csr_tpb;
  output reg [OVH_W-1:0] csr_overhead;
  output reg [LEAD_W-1:0] csr_preselect_ns;
  output reg [LEAD_W-1:0] csr_handback_ns;
  output reg [THR_W-1:0] csr_lossy_floor;
  output reg [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  output reg [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  output reg [NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  output reg [NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;

  // READBACK
  input wire [NSLOT_W-1:0] sched_act_num_slots;
  input wire [TIME_W-1:0] sched_act_epoch;
  input wire [NS_W-1:0] sched_act_guard;
  input wire [THR_BUS_W-1:0] adm_thr_active;
  input wire sched_running;
  input wire [SLOT_W-1:0] sched_slot;
  input wire [CNT_W-1:0] ing_free_count;
  output wire [WORD_W-1:0] regs_rd_glb;
  output wire [WORD_W-1:0] regs_rd_cls;
  output wire [WORD_W-1:0] regs_rd_thr;  // shadow or active thresholds

  integer k;

  // GLOBAL READ VIEW
  reg [WORD_W-1:0] rd_glb;

  always @(*) begin
    rd_glb = {WORD_W{1'b0}};
    case (setup_glb)
      GLB_ID: rd_glb = ID_VALUE;
      GLB_CONFIG: rd_glb = CONFIG_VALUE;
      GLB_STATUS: rd_glb = {{(WORD_W - 14) {1'b0}}, sched_slot, 7'd0, sched_running};
      GLB_COMMIT: rd_glb = {{(WORD_W - 3) {1'b0}}, csr_commit_pending};
      GLB_ERR_STATUS: rd_glb = err_status;
      GLB_ERR_ENABLE: rd_glb = err_enable;
      GLB_FREE_CELLS: rd_glb = {{(WORD_W - CNT_W) {1'b0}}, ing_free_count};
      GLB_EPOCH_LO: rd_glb = csr_epoch_shadow[WORD_W-1:0];
      GLB_EPOCH_HI: rd_glb = csr_epoch_shadow[TIME_W-1:WORD_W];
      GLB_GUARD_NS: rd_glb = csr_guard_shadow;
      GLB_NUM_SLOTS: rd_glb = {{(WORD_W - NSLOT_W) {1'b0}}, csr_num_slots_shadow};
      GLB_TIME_PER_BYTE: rd_glb = {{(WORD_W - TPB_W) {1'b0}}, csr_tpb};
      GLB_WIRE_OVERHEAD: rd_glb = {{(WORD_W - OVH_W) {1'b0}}, csr_overhead};
      GLB_PRESELECT_NS: rd_glb = {{(WORD_W - LEAD_W) {1'b0}}, csr_preselect_ns};
      GLB_HANDBACK_NS: rd_glb = {{(WORD_W - LEAD_W) {1'b0}}, csr_handback_ns};
      GLB_LOSSY_FLOOR: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_lossy_floor};
      GLB_SHARED_FLOOR: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_thr_shadow[THR_FLOOR_LSB+:THR_W]};
      GLB_MIN_SHARED: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_thr_shadow[THR_MIN_LSB+:THR_W]};
      GLB_EPOCH_LO_ACT: rd_glb = sched_act_epoch[WORD_W-1:0];
      GLB_EPOCH_HI_ACT: rd_glb = sched_act_epoch[TIME_W-1:WORD_W];
      GLB_GUARD_NS_ACT: rd_glb = sched_act_guard;
      GLB_NUM_SLOTS_ACT: rd_glb = {{(WORD_W - NSLOT_W) {1'b0}}, sched_act_num_slots};
      GLB_SHARED_FLOOR_ACT:
      rd_glb = {{(WORD_W - THR_W) {1'b0}}, adm_thr_active[THR_FLOOR_LSB+:THR_W]};
      GLB_MIN_SHARED_ACT: rd_glb = {{(WORD_W - THR_W) {1'b0}}, adm_thr_active[THR_MIN_LSB+:THR_W]};
      default: rd_glb = {WORD_W{1'b0}};
    endcase
  end

  // CLASS READ VIEWS
  function [WORD_W-1:0] thr_word;
    input [THR_BUS_W-1:0] table_bus;
    input [CLASS_W-1:0] cls;
    input [2:0] reg_sel;
    reg [THR_CLASS_W-1:0] fields;
    begin
      fields   = table_bus[cls*THR_CLASS_W+:THR_CLASS_W];
      thr_word = {WORD_W{1'b0}};
      case (reg_sel)
        CLS_LOSSLESS: thr_word[0] = fields[THR_LOSSLESS_LSB];
        CLS_XOFF_THR: thr_word[THR_W-1:0] = fields[THR_XOFF_LSB+:THR_W];
        CLS_XON_THR: thr_word[THR_W-1:0] = fields[THR_XON_LSB+:THR_W];
        CLS_ALPHA_HEADROOM: begin
          thr_word[ALPHA_W-1:0] = fields[THR_ALPHA_LSB+:ALPHA_W];
          thr_word[HEADROOM_FIELD_LSB+:THR_W] = fields[THR_HEADROOM_LSB+:THR_W];
        end
        default: thr_word = {WORD_W{1'b0}};
      endcase
    end
  endfunction

  reg [WORD_W-1:0] rd_cls;

  always @(*) begin
    rd_cls = {WORD_W{1'b0}};
    case (setup_cls_reg)
      CLS_PRIO: rd_cls[PRIO_W-1:0] = csr_prio[setup_class*PRIO_W+:PRIO_W];
      CLS_WDRR_QUANTUM: rd_cls[QUANTUM_W-1:0] = csr_quantum[setup_class*QUANTUM_W+:QUANTUM_W];
      CLS_STARVE_NS: rd_cls[NS_W-1:0] = csr_starve_ns[setup_class*NS_W+:NS_W];
      CLS_PAUSE_QUANTA: rd_cls[QUANTA_W-1:0] = csr_pause_quanta[setup_class*QUANTA_W+:QUANTA_W];
      default: rd_cls = {WORD_W{1'b0}};
    endcase
  end

  wire [WORD_W-1:0] rd_thr = thr_word(csr_thr_shadow, setup_class, setup_cls_reg);
  wire [WORD_W-1:0] rd_tha = thr_word(adm_thr_active, setup_class, setup_cls_reg);

  assign regs_rd_glb = rd_glb;
  assign regs_rd_cls = rd_cls;
  assign regs_rd_thr = setup_thr ? rd_thr : rd_tha;

  // GLOBAL REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_epoch_shadow     <= {TIME_W{1'b0}};
      csr_guard_shadow     <= RST_GUARD;
      csr_num_slots_shadow <= {NSLOT_W{1'b0}};
      csr_tpb              <= RST_TPB;
      csr_overhead         <= RST_OVERHEAD;
      csr_preselect_ns     <= RST_PRESELECT;
      csr_handback_ns      <= RST_HANDBACK;
      csr_lossy_floor      <= RST_LOSSY_FLOOR[THR_W-1:0];
    end else if (wr_glb) begin
      case (acc_glb)
        GLB_EPOCH_LO: csr_epoch_shadow[WORD_W-1:0] <= wr_word;
        GLB_EPOCH_HI: csr_epoch_shadow[TIME_W-1:WORD_W] <= wr_word;
        GLB_GUARD_NS: csr_guard_shadow <= wr_word;
        GLB_NUM_SLOTS: csr_num_slots_shadow <= wr_word[NSLOT_W-1:0];
        GLB_TIME_PER_BYTE: csr_tpb <= wr_word[TPB_W-1:0];
        GLB_WIRE_OVERHEAD: csr_overhead <= wr_word[OVH_W-1:0];
        GLB_PRESELECT_NS: csr_preselect_ns <= wr_word[LEAD_W-1:0];
        GLB_HANDBACK_NS: csr_handback_ns <= wr_word[LEAD_W-1:0];
        GLB_LOSSY_FLOOR: csr_lossy_floor <= wr_word[THR_W-1:0];
        default: ;
      endcase
    end
  end

  // PER-CLASS REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        csr_prio[k*PRIO_W+:PRIO_W]             <= k[PRIO_W-1:0];
        csr_quantum[k*QUANTUM_W+:QUANTUM_W]    <= RST_QUANTUM;
        csr_starve_ns[k*NS_W+:NS_W]            <= {NS_W{1'b0}};
        csr_pause_quanta[k*QUANTA_W+:QUANTA_W] <= RST_PAUSE;
      end
    end else if (wr_cls) begin
      case (acc_cls_reg)
        CLS_PRIO: csr_prio[acc_class*PRIO_W+:PRIO_W] <= wr_word[PRIO_W-1:0];
        CLS_WDRR_QUANTUM: csr_quantum[acc_class*QUANTUM_W+:QUANTUM_W] <= wr_word[QUANTUM_W-1:0];
        CLS_STARVE_NS: csr_starve_ns[acc_class*NS_W+:NS_W] <= wr_word[NS_W-1:0];
        CLS_PAUSE_QUANTA: csr_pause_quanta[acc_class*QUANTA_W+:QUANTA_W] <= wr_word[QUANTA_W-1:0];
        default: ;
      endcase
    end
  end

  // THRESHOLD SHADOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_thr_shadow <= THR_RESET;
    end else if (wr_thr) begin
      case (acc_cls_reg)
        CLS_LOSSLESS: csr_thr_shadow[acc_class*THR_CLASS_W+THR_LOSSLESS_LSB] <= wr_word[0];
        CLS_XOFF_THR:
        csr_thr_shadow[acc_class*THR_CLASS_W+THR_XOFF_LSB+:THR_W] <= wr_word[THR_W-1:0];
        CLS_XON_THR: csr_thr_shadow[acc_class*THR_CLASS_W+THR_XON_LSB+:THR_W] <= wr_word[THR_W-1:0];
        CLS_ALPHA_HEADROOM: begin
          csr_thr_shadow[acc_class*THR_CLASS_W+THR_ALPHA_LSB+:ALPHA_W] <= wr_word[ALPHA_W-1:0];
          csr_thr_shadow[acc_class*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W] <= wr_word[HEADROOM_FIELD_LSB+:THR_W];
        end
        default: ;
      endcase
    end else if (wr_glb && (acc_glb == GLB_SHARED_FLOOR)) begin
      csr_thr_shadow[THR_FLOOR_LSB+:THR_W] <= wr_word[THR_W-1:0];
    end else if (wr_glb && (acc_glb == GLB_MIN_SHARED)) begin
      csr_thr_shadow[THR_MIN_LSB+:THR_W] <= wr_word[THR_W-1:0];
    end
  end

endmodule
