// Ingress: segmentation, admission, bank allocation, cell links and free lists.
module htm_ing (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    ing_adm_chg_valid,
    ing_adm_chg_class,
    ing_adm_chg_sop,
    adm_ing_admit_sop,
    adm_ing_admit_cell,
    adm_ing_lossless,
    ing_buf_wr_valid,
    ing_buf_wr_cell,
    ing_buf_wr_data,
    ing_bank_wr_mask,
    rd_ing_bank_hold,
    csr_lossy_floor,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
    ing_qm_enq_valid,
    ing_qm_enq_voq,
    ing_qm_enq_desc,
    qm_ing_enq_ready,
    rd_free_valid,
    rd_free_cell,
    rd_free_port,
    rd_free_class,
    ing_rd_free_ready,
    ing_adm_ref_valid,
    ing_adm_ref_port,
    ing_adm_ref_class,
    ing_free_count,
    ing_ev_rx_frame,
    ing_ev_rx_bytes,
    ing_ev_drop
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam LIST_W = INDEX_W + 1;
  localparam LOG_DELAY = 384;  // cell write to the return of a discarded cell

  input wire clk;
  input wire rst_n;

  // INGRESS
  input wire [P*BEAT_W-1:0] s_axis_tdata;
  input wire [P*KEEP_W-1:0] s_axis_tkeep;
  input wire [P-1:0] s_axis_tlast;
  input wire [P*TUSER_IN_W-1:0] s_axis_tuser;
  input wire [P-1:0] s_axis_tvalid;
  output wire [P-1:0] s_axis_tready;

  // ADMISSION
  output wire [P-1:0] ing_adm_chg_valid;
  output wire [P*CLASS_W-1:0] ing_adm_chg_class;
  output wire [P-1:0] ing_adm_chg_sop;
  input wire [P*NUM_CLASSES-1:0] adm_ing_admit_sop;
  input wire [P*NUM_CLASSES-1:0] adm_ing_admit_cell;
  input wire [NUM_CLASSES-1:0] adm_ing_lossless;

  // BUFFER
  output wire [P-1:0] ing_buf_wr_valid;
  output wire [P*CELL_W-1:0] ing_buf_wr_cell;
  output wire [P*CELL_DATA_W-1:0] ing_buf_wr_data;
  output reg [NUM_BANKS-1:0] ing_bank_wr_mask;
  input wire [NUM_BANKS-1:0] rd_ing_bank_hold;
  input wire [THR_W-1:0] csr_lossy_floor;

  // QUEUE MANAGER
  output wire [P-1:0] ing_qm_link_valid;
  output wire [P*CELL_W-1:0] ing_qm_link_cell;
  output wire [P*CELL_W-1:0] ing_qm_link_next;
  input wire [P-1:0] qm_ing_link_ready;
  output wire [P-1:0] ing_qm_enq_valid;
  output wire [P*VOQ_W-1:0] ing_qm_enq_voq;
  output wire [P*DESC_W-1:0] ing_qm_enq_desc;
  input wire [P-1:0] qm_ing_enq_ready;

  // FREES
  input wire [NUM_OUTPUTS-1:0] rd_free_valid;
  input wire [NUM_OUTPUTS*CELL_W-1:0] rd_free_cell;
  input wire [NUM_OUTPUTS*PORT_W-1:0] rd_free_port;
  input wire [NUM_OUTPUTS*CLASS_W-1:0] rd_free_class;
  output wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;
  output wire [REF_LANES-1:0] ing_adm_ref_valid;
  output wire [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  output wire [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;
  output wire [CNT_W-1:0] ing_free_count;

  // EVENTS
  output wire [P-1:0] ing_ev_rx_frame;
  output wire [P*LEN_W-1:0] ing_ev_rx_bytes;
  output wire [P*NUM_DROPS-1:0] ing_ev_drop;

  // READY
  // The synchronized reset is a flop, so tready comes straight from it.
  assign s_axis_tready = {P{rst_n}};

  // FREE LISTS
  wire [          NUM_BANKS-1:0] free_bank_pop;
  wire [          NUM_BANKS-1:0] free_bank_avail;
  wire [  NUM_BANKS*INDEX_W-1:0] free_bank_head;
  wire [          NUM_PAIRS-1:0] free_pair_low;
  wire [          NUM_PAIRS-1:0] free_pair_pref_hi;
  wire [          NUM_BANKS-1:0] free_bank_above;
  wire [                  P-1:0] log_ret_valid;
  wire [           P*CELL_W-1:0] log_ret_cell;
  wire [          P*CLASS_W-1:0] log_ret_class;
  wire [        P*NUM_BANKS-1:0] log_ret_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // status observed by the bound checker
  wire [        2*NUM_BANKS-1:0] free_bank_push;
  wire [2*NUM_BANKS*INDEX_W-1:0] free_bank_push_index;
  wire [          NUM_BANKS-1:0] free_ram_wr;
  wire [          NUM_BANKS-1:0] free_ram_rd;
  wire [   NUM_BANKS*LIST_W-1:0] free_ram_count;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_ing_free #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_free (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_free_valid       (rd_free_valid),
      .rd_free_cell        (rd_free_cell),
      .rd_free_port        (rd_free_port),
      .rd_free_class       (rd_free_class),
      .ing_rd_free_ready   (ing_rd_free_ready),
      .log_ret_valid       (log_ret_valid),
      .log_ret_cell        (log_ret_cell),
      .log_ret_class       (log_ret_class),
      .log_ret_bank        (log_ret_bank),
      .free_lossy_floor    (csr_lossy_floor),
      .ing_adm_ref_valid   (ing_adm_ref_valid),
      .ing_adm_ref_port    (ing_adm_ref_port),
      .ing_adm_ref_class   (ing_adm_ref_class),
      .free_bank_pop       (free_bank_pop),
      .free_bank_avail     (free_bank_avail),
      .free_bank_head      (free_bank_head),
      .free_pair_low       (free_pair_low),
      .free_pair_pref_hi   (free_pair_pref_hi),
      .free_bank_above     (free_bank_above),
      .free_bank_push      (free_bank_push),
      .free_bank_push_index(free_bank_push_index),
      .free_ram_wr         (free_ram_wr),
      .free_ram_rd         (free_ram_rd),
      .free_ram_count      (free_ram_count),
      .ing_free_count      (ing_free_count)
  );

  // SPARE PAIRS
  wire [          P-1:0] port_pred_busy;
  wire [          P-1:0] port_pred_idle;
  wire [          P-1:0] port_pred_lossy;
  wire [          P-1:0] port_pred_shallow;
  wire [          P-1:0] spare_closed;
  /* verilator lint_off UNUSEDSIGNAL */
  // status observed by the bound checker
  wire [          P-1:0] spare_passed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P*NUM_PAIRS-1:0] spare_borrow_oh;
  wire [   P*PAIR_W-1:0] spare_borrow_pair;

  htm_ing_spare #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_spare (
      .clk               (clk),
      .rst_n             (rst_n),
      .spare_pred_busy   (port_pred_busy),
      .spare_pred_idle   (port_pred_idle),
      .spare_pred_lossy  (port_pred_lossy),
      .spare_pred_shallow(port_pred_shallow),
      .spare_bank_avail  (free_bank_avail),
      .spare_bank_hold   (rd_ing_bank_hold),
      .spare_bank_above  (free_bank_above),
      .spare_pair_low    (free_pair_low),
      .spare_closed      (spare_closed),
      .spare_passed      (spare_passed),
      .spare_borrow_oh   (spare_borrow_oh),
      .spare_borrow_pair (spare_borrow_pair)
  );

  // PORTS
  wire [P*NUM_BANKS-1:0] port_bank_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // status observed by the bound checker
  wire [          P-1:0] port_cf_full;
  wire [          P-1:0] port_frame_end;
  wire [          P-1:0] port_frame_enq;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      htm_ing_port #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS),
          .PORT_ID  (p),
          .LOG_DELAY(LOG_DELAY)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .port_beat_valid  (s_axis_tvalid[p] && rst_n),
          .port_beat_data   (s_axis_tdata[p*BEAT_W+:BEAT_W]),
          .port_beat_keep   (s_axis_tkeep[p*KEEP_W+:KEEP_W]),
          .port_beat_last   (s_axis_tlast[p]),
          .port_beat_user   (s_axis_tuser[p*TUSER_IN_W+:TUSER_IN_W]),
          .port_admit_sop   (adm_ing_admit_sop[p*NUM_CLASSES+:NUM_CLASSES]),
          .port_admit_cell  (adm_ing_admit_cell[p*NUM_CLASSES+:NUM_CLASSES]),
          .port_lossless    (adm_ing_lossless),
          .port_bank_avail  (free_bank_avail),
          .port_bank_hold   (rd_ing_bank_hold),
          .port_bank_head   (free_bank_head),
          .port_bank_above  (free_bank_above),
          .port_pair_pref_hi(free_pair_pref_hi),
          .port_closed      (spare_closed[p]),
          .port_borrow_oh   (spare_borrow_oh[p*NUM_PAIRS+:NUM_PAIRS]),
          .port_borrow_pair (spare_borrow_pair[p*PAIR_W+:PAIR_W]),
          .port_pred_busy   (port_pred_busy[p]),
          .port_pred_idle   (port_pred_idle[p]),
          .port_pred_lossy  (port_pred_lossy[p]),
          .port_pred_shallow(port_pred_shallow[p]),
          .port_bank_pop    (port_bank_pop[p*NUM_BANKS+:NUM_BANKS]),
          .port_wr_valid    (ing_buf_wr_valid[p]),
          .port_wr_cell     (ing_buf_wr_cell[p*CELL_W+:CELL_W]),
          .port_wr_data     (ing_buf_wr_data[p*CELL_DATA_W+:CELL_DATA_W]),
          .port_chg_valid   (ing_adm_chg_valid[p]),
          .port_chg_class   (ing_adm_chg_class[p*CLASS_W+:CLASS_W]),
          .port_chg_sop     (ing_adm_chg_sop[p]),
          .port_link_valid  (ing_qm_link_valid[p]),
          .port_link_cell   (ing_qm_link_cell[p*CELL_W+:CELL_W]),
          .port_link_next   (ing_qm_link_next[p*CELL_W+:CELL_W]),
          .port_link_ready  (qm_ing_link_ready[p]),
          .port_enq_valid   (ing_qm_enq_valid[p]),
          .port_enq_voq     (ing_qm_enq_voq[p*VOQ_W+:VOQ_W]),
          .port_enq_desc    (ing_qm_enq_desc[p*DESC_W+:DESC_W]),
          .port_enq_ready   (qm_ing_enq_ready[p]),
          .port_ret_valid   (log_ret_valid[p]),
          .port_ret_cell    (log_ret_cell[p*CELL_W+:CELL_W]),
          .port_ret_class   (log_ret_class[p*CLASS_W+:CLASS_W]),
          .port_ret_bank    (log_ret_bank[p*NUM_BANKS+:NUM_BANKS]),
          .port_ev_rx_frame (ing_ev_rx_frame[p]),
          .port_ev_rx_bytes (ing_ev_rx_bytes[p*LEN_W+:LEN_W]),
          .port_ev_drop     (ing_ev_drop[p*NUM_DROPS+:NUM_DROPS]),
          .port_cf_full     (port_cf_full[p]),
          .port_frame_end   (port_frame_end[p]),
          .port_frame_enq   (port_frame_enq[p])
      );
    end
  endgenerate

  // BANK POPS
  // A port writes its owned pair or a pair lent to it alone, so at most one
  // pop reaches a bank.
  reg [NUM_BANKS-1:0] alloc_bank_pop;
  integer i;

  always @(*) begin
    alloc_bank_pop = {NUM_BANKS{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      alloc_bank_pop = alloc_bank_pop | port_bank_pop[i*NUM_BANKS+:NUM_BANKS];
    end
  end

  assign free_bank_pop = alloc_bank_pop;

  // WRITE MASK
  integer w;

  always @(*) begin
    ing_bank_wr_mask = {NUM_BANKS{1'b0}};
    for (w = 0; w < P; w = w + 1) begin
      if (ing_buf_wr_valid[w]) begin
        ing_bank_wr_mask = ing_bank_wr_mask |
            ({{(NUM_BANKS - 1) {1'b0}}, 1'b1} << ing_buf_wr_cell[w*CELL_W+INDEX_W+:BANK_W]);
      end
    end
  end

endmodule
