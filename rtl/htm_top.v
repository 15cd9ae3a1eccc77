// Hartland-TM traffic manager top level.
module htm_top (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    pkt_axis_tdata,
    pkt_axis_tkeep,
    pkt_axis_tlast,
    pkt_axis_tuser,
    pkt_axis_tvalid,
    pkt_axis_tready,
    circuit_ready,
    circuit_down,
    timebase_ns,
    pfc_xoff,
    pfc_quanta,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PPROT,
    PRDATA,
    PREADY,
    PSLVERR,
    irq
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = (2 * NUM_PORTS <= 16) ? 16 : (2 * NUM_PORTS <= 32) ? 32 : 64;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;

  // INGRESS
  input wire [       NUM_PORTS*256-1:0] s_axis_tdata;
  input wire [        NUM_PORTS*32-1:0] s_axis_tkeep;
  input wire [           NUM_PORTS-1:0] s_axis_tlast;
  input wire [NUM_PORTS*TUSER_IN_W-1:0] s_axis_tuser;
  input wire [           NUM_PORTS-1:0] s_axis_tvalid;
  output wire [           NUM_PORTS-1:0] s_axis_tready;

  // UPLINKS
  output wire [        NUM_PORTS*256-1:0] m_axis_tdata;
  output wire [         NUM_PORTS*32-1:0] m_axis_tkeep;
  output wire [            NUM_PORTS-1:0] m_axis_tlast;
  output wire [NUM_PORTS*TUSER_OUT_W-1:0] m_axis_tuser;
  output wire [            NUM_PORTS-1:0] m_axis_tvalid;
  input wire [            NUM_PORTS-1:0] m_axis_tready;

  // PACKET PATH
  output wire [        255:0] pkt_axis_tdata;
  output wire [         31:0] pkt_axis_tkeep;
  output wire pkt_axis_tlast;
  output wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  output wire pkt_axis_tvalid;
  input wire pkt_axis_tready;

  // CIRCUITS AND TIME
  input wire [NUM_PORTS-1:0] circuit_ready;
  input wire [NUM_PORTS-1:0] circuit_down;
  input wire [         63:0] timebase_ns;

  // PFC
  output wire [   NUM_PORTS*8-1:0] pfc_xoff;
  output wire [NUM_PORTS*8*16-1:0] pfc_quanta;

  // APB
  input wire PSEL;
  input wire PENABLE;
  input wire PWRITE;
  input wire [15:0] PADDR;
  input wire [31:0] PWDATA;
  input wire [ 3:0] PSTRB;
  input wire [ 2:0] PPROT;
  output wire [31:0] PRDATA;
  output wire PREADY;
  output wire PSLVERR;
  output wire irq;

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam B = NUM_BANKS;

  // RESET
  wire core_rst_n;

  htm_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // INGRESS TO ADMISSION
  wire [              P-1:0] ing_adm_chg_valid;
  wire [      P*CLASS_W-1:0] ing_adm_chg_class;
  wire [              P-1:0] ing_adm_chg_sop;
  wire [  P*NUM_CLASSES-1:0] adm_ing_admit_sop;
  wire [  P*NUM_CLASSES-1:0] adm_ing_admit_cell;
  wire [    NUM_CLASSES-1:0] adm_ing_lossless;

  // INGRESS TO BUFFER
  wire [              P-1:0] ing_buf_wr_valid;
  wire [       P*CELL_W-1:0] ing_buf_wr_cell;
  wire [  P*CELL_DATA_W-1:0] ing_buf_wr_data;
  wire [              B-1:0] ing_bank_wr_mask;
  wire [              B-1:0] rd_ing_bank_hold;

  // INGRESS TO QUEUE MANAGER
  wire [              P-1:0] ing_qm_link_valid;
  wire [       P*CELL_W-1:0] ing_qm_link_cell;
  wire [       P*CELL_W-1:0] ing_qm_link_next;
  wire [              P-1:0] qm_ing_link_ready;
  wire [              P-1:0] ing_qm_enq_valid;
  wire [        P*VOQ_W-1:0] ing_qm_enq_voq;
  wire [       P*DESC_W-1:0] ing_qm_enq_desc;
  wire [              P-1:0] qm_ing_enq_ready;

  // FREES
  wire [              O-1:0] rd_free_valid;
  wire [       O*CELL_W-1:0] rd_free_cell;
  wire [       O*PORT_W-1:0] rd_free_port;
  wire [      O*CLASS_W-1:0] rd_free_class;
  wire [              O-1:0] ing_rd_free_ready;
  wire [      REF_LANES-1:0] ing_adm_ref_valid;
  wire [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  wire [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;
  wire [          CNT_W-1:0] ing_free_count;

  // DRAIN TO QUEUE MANAGER
  wire [              O-1:0] drn_qm_disp_valid;
  wire [        O*VOQ_W-1:0] drn_qm_disp_voq;
  wire [        O*SEQ_W-1:0] drn_qm_disp_seq;
  wire [              O-1:0] qm_drn_disp_ready;
  wire [       O*DESC_W-1:0] qm_drn_disp_desc;
  wire [        O*ROW_W-1:0] drn_qm_view_row;
  wire [  O*NUM_CLASSES-1:0] qm_drn_view_head_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len;
  wire [  O*NUM_CLASSES-1:0] qm_drn_view_head_ready;
  wire [  O*NUM_CLASSES-1:0] qm_drn_view_next_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len;
  wire [       NUM_VOQS-1:0] qm_nonempty;
  wire [          VOQ_W-1:0] drn_qm_scan_voq;
  wire [        STAMP_W-1:0] qm_drn_scan_stamp;
  wire                       drn_qm_rst_valid;
  wire [          VOQ_W-1:0] drn_qm_rst_voq;
  wire [         DESC_W-1:0] drn_qm_rst_desc;
  wire                       qm_drn_rst_ready;
  wire [              O-1:0] drn_close_req;
  wire [              O-1:0] drn_close_trunc;
  wire [              P-1:0] drn_rd_down;
  wire [              O-1:0] qm_close_ack;

  // QUEUE MANAGER TO READ PATH
  wire [              O-1:0] qm_rd_req_valid;
  wire [       O*CELL_W-1:0] qm_rd_req_cell;
  wire [       O*META_W-1:0] qm_rd_req_meta;
  wire [              O-1:0] rd_qm_req_ready;
  wire [              O-1:0] qm_rd_first_valid;
  wire [       O*BANK_W-1:0] qm_rd_first_bank;
  wire [              O-1:0] rd_qm_busy_valid;
  wire [        O*SEQ_W-1:0] rd_qm_busy_seq;
  wire [              O-1:0] rd_qm_cut_valid;
  wire [        O*SEQ_W-1:0] rd_qm_cut_seq;
  wire [              O-1:0] qm_rd_cut_ready;
  wire [              O-1:0] qm_rd_tail_valid;
  wire [       O*CELL_W-1:0] qm_rd_tail_cell;
  wire [       O*PORT_W-1:0] qm_rd_tail_port;
  wire [      O*CLASS_W-1:0] qm_rd_tail_class;
  wire [              O-1:0] rd_qm_tail_ready;

  // READ PATH TO BUFFER
  wire [              B-1:0] rd_buf_rd_valid;
  wire [      B*INDEX_W-1:0] rd_buf_rd_index;
  wire [        B*OUT_W-1:0] rd_buf_rd_out;
  wire [        B*ROB_W-1:0] rd_buf_rd_tag;
  wire [              O-1:0] buf_rd_ret_valid;
  wire [        O*ROB_W-1:0] buf_rd_ret_tag;
  wire [  O*CELL_DATA_W-1:0] buf_rd_ret_data;

  // READ PATH TO DRAIN
  wire [              O-1:0] drn_rd_start_ok;
  wire [        O*SEQ_W-1:0] drn_rd_start_ok_seq;
  wire [              O-1:0] rd_drn_start;
  wire [        O*SEQ_W-1:0] rd_drn_start_seq;
  wire [              O-1:0] rd_drn_retire;
  wire [        O*SEQ_W-1:0] rd_drn_retire_seq;
  wire [              O-1:0] rd_drn_stall;
  wire [              O-1:0] rd_close_ack;

  // SCHEDULE TO DRAIN
  wire                       sched_drn_running;
  wire                       sched_drn_boundary;
  wire [              P-1:0] sched_drn_cur_valid;
  wire [        P*ROW_W-1:0] sched_drn_cur_row;
  wire [         TIME_W-1:0] sched_drn_cur_end;
  wire [         TIME_W-1:0] sched_drn_cur_deadline;
  wire                       sched_drn_next_locked;
  wire [              P-1:0] sched_drn_next_valid;
  wire [        P*ROW_W-1:0] sched_drn_next_row;
  wire [         TIME_W-1:0] sched_drn_next_start;
  wire [         TIME_W-1:0] sched_drn_next_deadline;
  wire [      NUM_DESTS-1:0] sched_drn_hb_rows;
  wire                       sched_drn_idle;
  wire                       sched_drn_start_hold;
  wire                       sched_thr_load;

  // CONFIGURATION AND READBACK
  wire [                    2:0] csr_commit_pending;
  wire                           csr_sched_commit;
  wire [                    2:0] sched_commit_done;
  wire                           csr_sch_rd;
  wire [         SLOT_W+5:0] csr_sch_addr;
  wire                           csr_sch_wr;
  wire [                   31:0] csr_sch_wdata;
  wire [                    3:0] csr_sch_strb;
  wire [                   31:0] sched_csr_rdata;
  wire                           sched_csr_busy;
  wire [                    6:0] csr_num_slots_shadow;
  wire [             TIME_W-1:0] csr_epoch_shadow;
  wire [               NS_W-1:0] csr_guard_shadow;
  wire [      NUM_DESTS*ROW_W-1:0] csr_remap_shadow;
  wire [          THR_BUS_W-1:0] csr_thr_shadow;
  wire [                   23:0] csr_tpb;
  wire [                    7:0] csr_overhead;
  wire [                   15:0] csr_preselect_ns;
  wire [                   15:0] csr_handback_ns;
  wire [              THR_W-1:0] csr_lossy_floor;
  wire [   NUM_CLASSES*PRIO_W-1:0] csr_prio;
  wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  wire [     NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  wire [ NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;
  wire [                    6:0] sched_act_num_slots;
  wire [             TIME_W-1:0] sched_act_epoch;
  wire [               NS_W-1:0] sched_act_guard;
  wire [      NUM_DESTS*ROW_W-1:0] sched_act_remap;
  wire [          THR_BUS_W-1:0] adm_thr_active;
  wire                           sched_running;
  wire [             SLOT_W-1:0] sched_slot;

  // EVENTS
  wire [              P-1:0] ing_ev_rx_frame;
  wire [        P*LEN_W-1:0] ing_ev_rx_bytes;
  wire [    P*NUM_DROPS-1:0] ing_ev_drop;
  wire [              P-1:0] adm_ev_xoff_rise;
  wire [              O-1:0] rd_ev_tx_frame;
  wire [            O*6-1:0] rd_ev_tx_bytes;
  wire [              O-1:0] rd_ev_trunc;
  wire [              O-1:0] drn_ev_rewind;
  wire                       drn_ev_starved;
  wire                       sched_ev_commit;
  wire [              P-1:0] sched_ev_dup_row;

  // INGRESS
  htm_ing #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_ing (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .ing_adm_chg_valid (ing_adm_chg_valid),
      .ing_adm_chg_class (ing_adm_chg_class),
      .ing_adm_chg_sop   (ing_adm_chg_sop),
      .adm_ing_admit_sop (adm_ing_admit_sop),
      .adm_ing_admit_cell(adm_ing_admit_cell),
      .adm_ing_lossless  (adm_ing_lossless),
      .ing_buf_wr_valid  (ing_buf_wr_valid),
      .ing_buf_wr_cell   (ing_buf_wr_cell),
      .ing_buf_wr_data   (ing_buf_wr_data),
      .ing_bank_wr_mask  (ing_bank_wr_mask),
      .rd_ing_bank_hold  (rd_ing_bank_hold),
      .csr_lossy_floor   (csr_lossy_floor),
      .ing_qm_link_valid (ing_qm_link_valid),
      .ing_qm_link_cell  (ing_qm_link_cell),
      .ing_qm_link_next  (ing_qm_link_next),
      .qm_ing_link_ready (qm_ing_link_ready),
      .ing_qm_enq_valid  (ing_qm_enq_valid),
      .ing_qm_enq_voq    (ing_qm_enq_voq),
      .ing_qm_enq_desc   (ing_qm_enq_desc),
      .qm_ing_enq_ready  (qm_ing_enq_ready),
      .rd_free_valid     (rd_free_valid),
      .rd_free_cell      (rd_free_cell),
      .rd_free_port      (rd_free_port),
      .rd_free_class     (rd_free_class),
      .ing_rd_free_ready (ing_rd_free_ready),
      .ing_adm_ref_valid (ing_adm_ref_valid),
      .ing_adm_ref_port  (ing_adm_ref_port),
      .ing_adm_ref_class (ing_adm_ref_class),
      .ing_free_count    (ing_free_count),
      .ing_ev_rx_frame   (ing_ev_rx_frame),
      .ing_ev_rx_bytes   (ing_ev_rx_bytes),
      .ing_ev_drop       (ing_ev_drop)
  );

  // ADMISSION
  htm_adm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_adm (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ing_adm_chg_valid (ing_adm_chg_valid),
      .ing_adm_chg_class (ing_adm_chg_class),
      .ing_adm_chg_sop   (ing_adm_chg_sop),
      .adm_ing_admit_sop (adm_ing_admit_sop),
      .adm_ing_admit_cell(adm_ing_admit_cell),
      .adm_ing_lossless  (adm_ing_lossless),
      .ing_adm_ref_valid (ing_adm_ref_valid),
      .ing_adm_ref_port  (ing_adm_ref_port),
      .ing_adm_ref_class (ing_adm_ref_class),
      .csr_thr_shadow    (csr_thr_shadow),
      .sched_thr_load    (sched_thr_load),
      .adm_thr_active    (adm_thr_active),
      .csr_pause_quanta  (csr_pause_quanta),
      .pfc_xoff          (pfc_xoff),
      .pfc_quanta        (pfc_quanta),
      .adm_ev_xoff_rise  (adm_ev_xoff_rise)
  );

  // CELL BUFFER
  htm_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_buf (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ing_buf_wr_valid(ing_buf_wr_valid),
      .ing_buf_wr_cell (ing_buf_wr_cell),
      .ing_buf_wr_data (ing_buf_wr_data),
      .rd_buf_rd_valid (rd_buf_rd_valid),
      .rd_buf_rd_index (rd_buf_rd_index),
      .rd_buf_rd_out   (rd_buf_rd_out),
      .rd_buf_rd_tag   (rd_buf_rd_tag),
      .buf_rd_ret_valid(buf_rd_ret_valid),
      .buf_rd_ret_tag  (buf_rd_ret_tag),
      .buf_rd_ret_data (buf_rd_ret_data)
  );

  // QUEUE MANAGER
  htm_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_qm (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .timebase_ns           (timebase_ns),
      .ing_qm_link_valid     (ing_qm_link_valid),
      .ing_qm_link_cell      (ing_qm_link_cell),
      .ing_qm_link_next      (ing_qm_link_next),
      .qm_ing_link_ready     (qm_ing_link_ready),
      .ing_qm_enq_valid      (ing_qm_enq_valid),
      .ing_qm_enq_voq        (ing_qm_enq_voq),
      .ing_qm_enq_desc       (ing_qm_enq_desc),
      .qm_ing_enq_ready      (qm_ing_enq_ready),
      .drn_qm_disp_valid     (drn_qm_disp_valid),
      .drn_qm_disp_voq       (drn_qm_disp_voq),
      .drn_qm_disp_seq       (drn_qm_disp_seq),
      .qm_drn_disp_ready     (qm_drn_disp_ready),
      .qm_drn_disp_desc      (qm_drn_disp_desc),
      .drn_qm_view_row       (drn_qm_view_row),
      .qm_drn_view_head_valid(qm_drn_view_head_valid),
      .qm_drn_view_head_len  (qm_drn_view_head_len),
      .qm_drn_view_head_ready(qm_drn_view_head_ready),
      .qm_drn_view_next_valid(qm_drn_view_next_valid),
      .qm_drn_view_next_len  (qm_drn_view_next_len),
      .qm_nonempty           (qm_nonempty),
      .drn_qm_scan_voq       (drn_qm_scan_voq),
      .qm_drn_scan_stamp     (qm_drn_scan_stamp),
      .drn_qm_rst_valid      (drn_qm_rst_valid),
      .drn_qm_rst_voq        (drn_qm_rst_voq),
      .drn_qm_rst_desc       (drn_qm_rst_desc),
      .qm_drn_rst_ready      (qm_drn_rst_ready),
      .drn_close_req         (drn_close_req),
      .qm_close_ack          (qm_close_ack),
      .qm_rd_req_valid       (qm_rd_req_valid),
      .qm_rd_req_cell        (qm_rd_req_cell),
      .qm_rd_req_meta        (qm_rd_req_meta),
      .rd_qm_req_ready       (rd_qm_req_ready),
      .qm_rd_first_valid     (qm_rd_first_valid),
      .qm_rd_first_bank      (qm_rd_first_bank),
      .rd_qm_busy_valid      (rd_qm_busy_valid),
      .rd_qm_busy_seq        (rd_qm_busy_seq),
      .rd_qm_cut_valid       (rd_qm_cut_valid),
      .rd_qm_cut_seq         (rd_qm_cut_seq),
      .qm_rd_cut_ready       (qm_rd_cut_ready),
      .qm_rd_tail_valid      (qm_rd_tail_valid),
      .qm_rd_tail_cell       (qm_rd_tail_cell),
      .qm_rd_tail_port       (qm_rd_tail_port),
      .qm_rd_tail_class      (qm_rd_tail_class),
      .rd_qm_tail_ready      (rd_qm_tail_ready)
  );

  // READ PATH AND EGRESS
  htm_rd #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_rd (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .qm_rd_req_valid    (qm_rd_req_valid),
      .qm_rd_req_cell     (qm_rd_req_cell),
      .qm_rd_req_meta     (qm_rd_req_meta),
      .rd_qm_req_ready    (rd_qm_req_ready),
      .qm_rd_first_valid  (qm_rd_first_valid),
      .qm_rd_first_bank   (qm_rd_first_bank),
      .rd_qm_busy_valid   (rd_qm_busy_valid),
      .rd_qm_busy_seq     (rd_qm_busy_seq),
      .rd_qm_cut_valid    (rd_qm_cut_valid),
      .rd_qm_cut_seq      (rd_qm_cut_seq),
      .qm_rd_cut_ready    (qm_rd_cut_ready),
      .qm_rd_tail_valid   (qm_rd_tail_valid),
      .qm_rd_tail_cell    (qm_rd_tail_cell),
      .qm_rd_tail_port    (qm_rd_tail_port),
      .qm_rd_tail_class   (qm_rd_tail_class),
      .rd_qm_tail_ready   (rd_qm_tail_ready),
      .ing_bank_wr_mask   (ing_bank_wr_mask),
      .rd_ing_bank_hold   (rd_ing_bank_hold),
      .rd_buf_rd_valid    (rd_buf_rd_valid),
      .rd_buf_rd_index    (rd_buf_rd_index),
      .rd_buf_rd_out      (rd_buf_rd_out),
      .rd_buf_rd_tag      (rd_buf_rd_tag),
      .buf_rd_ret_valid   (buf_rd_ret_valid),
      .buf_rd_ret_tag     (buf_rd_ret_tag),
      .buf_rd_ret_data    (buf_rd_ret_data),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .pkt_axis_tdata     (pkt_axis_tdata),
      .pkt_axis_tkeep     (pkt_axis_tkeep),
      .pkt_axis_tlast     (pkt_axis_tlast),
      .pkt_axis_tuser     (pkt_axis_tuser),
      .pkt_axis_tvalid    (pkt_axis_tvalid),
      .pkt_axis_tready    (pkt_axis_tready),
      .rd_free_valid      (rd_free_valid),
      .rd_free_cell       (rd_free_cell),
      .rd_free_port       (rd_free_port),
      .rd_free_class      (rd_free_class),
      .ing_rd_free_ready  (ing_rd_free_ready),
      .drn_rd_start_ok    (drn_rd_start_ok),
      .drn_rd_start_ok_seq(drn_rd_start_ok_seq),
      .rd_drn_start       (rd_drn_start),
      .rd_drn_start_seq   (rd_drn_start_seq),
      .rd_drn_retire      (rd_drn_retire),
      .rd_drn_retire_seq  (rd_drn_retire_seq),
      .rd_drn_stall       (rd_drn_stall),
      .drn_close_req      (drn_close_req),
      .drn_close_trunc    (drn_close_trunc),
      .drn_rd_down        (drn_rd_down),
      .qm_close_ack       (qm_close_ack),
      .rd_close_ack       (rd_close_ack),
      .rd_ev_tx_frame     (rd_ev_tx_frame),
      .rd_ev_tx_bytes     (rd_ev_tx_bytes),
      .rd_ev_trunc        (rd_ev_trunc)
  );

  // SCHEDULE
  htm_sched #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .timebase_ns            (timebase_ns),
      .csr_commit_pending     (csr_commit_pending),
      .csr_sched_commit       (csr_sched_commit),
      .sched_commit_done      (sched_commit_done),
      .csr_sch_rd             (csr_sch_rd),
      .csr_sch_addr           (csr_sch_addr),
      .csr_sch_wr             (csr_sch_wr),
      .csr_sch_wdata          (csr_sch_wdata),
      .csr_sch_strb           (csr_sch_strb),
      .sched_csr_rdata        (sched_csr_rdata),
      .sched_csr_busy         (sched_csr_busy),
      .csr_num_slots_shadow   (csr_num_slots_shadow),
      .csr_epoch_shadow       (csr_epoch_shadow),
      .csr_guard_shadow       (csr_guard_shadow),
      .csr_remap_shadow       (csr_remap_shadow),
      .csr_preselect_ns       (csr_preselect_ns),
      .csr_handback_ns        (csr_handback_ns),
      .sched_act_num_slots    (sched_act_num_slots),
      .sched_act_epoch        (sched_act_epoch),
      .sched_act_guard        (sched_act_guard),
      .sched_act_remap        (sched_act_remap),
      .sched_running          (sched_running),
      .sched_slot             (sched_slot),
      .sched_thr_load         (sched_thr_load),
      .sched_drn_running      (sched_drn_running),
      .sched_drn_boundary     (sched_drn_boundary),
      .sched_drn_cur_valid    (sched_drn_cur_valid),
      .sched_drn_cur_row      (sched_drn_cur_row),
      .sched_drn_cur_end      (sched_drn_cur_end),
      .sched_drn_cur_deadline (sched_drn_cur_deadline),
      .sched_drn_next_locked  (sched_drn_next_locked),
      .sched_drn_next_valid   (sched_drn_next_valid),
      .sched_drn_next_row     (sched_drn_next_row),
      .sched_drn_next_start   (sched_drn_next_start),
      .sched_drn_next_deadline(sched_drn_next_deadline),
      .sched_drn_hb_rows      (sched_drn_hb_rows),
      .sched_drn_idle         (sched_drn_idle),
      .sched_drn_start_hold   (sched_drn_start_hold),
      .sched_ev_commit        (sched_ev_commit),
      .sched_ev_dup_row       (sched_ev_dup_row)
  );

  // DRAIN
  htm_drain #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_drain (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .timebase_ns            (timebase_ns),
      .circuit_ready          (circuit_ready),
      .circuit_down           (circuit_down),
      .sched_drn_running      (sched_drn_running),
      .sched_drn_boundary     (sched_drn_boundary),
      .sched_drn_cur_valid    (sched_drn_cur_valid),
      .sched_drn_cur_row      (sched_drn_cur_row),
      .sched_drn_cur_end      (sched_drn_cur_end),
      .sched_drn_cur_deadline (sched_drn_cur_deadline),
      .sched_drn_next_locked  (sched_drn_next_locked),
      .sched_drn_next_valid   (sched_drn_next_valid),
      .sched_drn_next_row     (sched_drn_next_row),
      .sched_drn_next_start   (sched_drn_next_start),
      .sched_drn_next_deadline(sched_drn_next_deadline),
      .sched_drn_hb_rows      (sched_drn_hb_rows),
      .sched_drn_idle         (sched_drn_idle),
      .sched_drn_start_hold   (sched_drn_start_hold),
      .csr_sched_commit       (csr_sched_commit),
      .csr_tpb                (csr_tpb),
      .csr_overhead           (csr_overhead),
      .csr_preselect_ns       (csr_preselect_ns),
      .csr_prio               (csr_prio),
      .csr_quantum            (csr_quantum),
      .csr_starve_ns          (csr_starve_ns),
      .drn_qm_disp_valid      (drn_qm_disp_valid),
      .drn_qm_disp_voq        (drn_qm_disp_voq),
      .drn_qm_disp_seq        (drn_qm_disp_seq),
      .qm_drn_disp_ready      (qm_drn_disp_ready),
      .qm_drn_disp_desc       (qm_drn_disp_desc),
      .drn_qm_view_row        (drn_qm_view_row),
      .qm_drn_view_head_valid (qm_drn_view_head_valid),
      .qm_drn_view_head_len   (qm_drn_view_head_len),
      .qm_drn_view_head_ready (qm_drn_view_head_ready),
      .qm_drn_view_next_valid (qm_drn_view_next_valid),
      .qm_drn_view_next_len   (qm_drn_view_next_len),
      .qm_nonempty            (qm_nonempty),
      .drn_qm_scan_voq        (drn_qm_scan_voq),
      .qm_drn_scan_stamp      (qm_drn_scan_stamp),
      .drn_qm_rst_valid       (drn_qm_rst_valid),
      .drn_qm_rst_voq         (drn_qm_rst_voq),
      .drn_qm_rst_desc        (drn_qm_rst_desc),
      .qm_drn_rst_ready       (qm_drn_rst_ready),
      .drn_close_req          (drn_close_req),
      .drn_close_trunc        (drn_close_trunc),
      .drn_rd_down            (drn_rd_down),
      .drn_rd_start_ok        (drn_rd_start_ok),
      .drn_rd_start_ok_seq    (drn_rd_start_ok_seq),
      .rd_drn_start           (rd_drn_start),
      .rd_drn_start_seq       (rd_drn_start_seq),
      .rd_drn_retire          (rd_drn_retire),
      .rd_drn_retire_seq      (rd_drn_retire_seq),
      .rd_drn_stall           (rd_drn_stall),
      .rd_close_ack           (rd_close_ack),
      .drn_ev_rewind          (drn_ev_rewind),
      .drn_ev_starved         (drn_ev_starved)
  );

  // REGISTERS
  htm_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .PSEL                (PSEL),
      .PENABLE             (PENABLE),
      .PWRITE              (PWRITE),
      .PADDR               (PADDR),
      .PWDATA              (PWDATA),
      .PSTRB               (PSTRB),
      .PPROT               (PPROT),
      .PRDATA              (PRDATA),
      .PREADY              (PREADY),
      .PSLVERR             (PSLVERR),
      .irq                 (irq),
      .csr_commit_pending  (csr_commit_pending),
      .csr_sched_commit    (csr_sched_commit),
      .sched_commit_done   (sched_commit_done),
      .csr_sch_rd          (csr_sch_rd),
      .csr_sch_addr        (csr_sch_addr),
      .csr_sch_wr          (csr_sch_wr),
      .csr_sch_wdata       (csr_sch_wdata),
      .csr_sch_strb        (csr_sch_strb),
      .sched_csr_rdata     (sched_csr_rdata),
      .sched_csr_busy      (sched_csr_busy),
      .csr_num_slots_shadow(csr_num_slots_shadow),
      .csr_epoch_shadow    (csr_epoch_shadow),
      .csr_guard_shadow    (csr_guard_shadow),
      .csr_remap_shadow    (csr_remap_shadow),
      .csr_thr_shadow      (csr_thr_shadow),
      .csr_tpb             (csr_tpb),
      .csr_overhead        (csr_overhead),
      .csr_preselect_ns    (csr_preselect_ns),
      .csr_handback_ns     (csr_handback_ns),
      .csr_lossy_floor     (csr_lossy_floor),
      .csr_prio            (csr_prio),
      .csr_quantum         (csr_quantum),
      .csr_starve_ns       (csr_starve_ns),
      .csr_pause_quanta    (csr_pause_quanta),
      .sched_act_num_slots (sched_act_num_slots),
      .sched_act_epoch     (sched_act_epoch),
      .sched_act_guard     (sched_act_guard),
      .sched_act_remap     (sched_act_remap),
      .adm_thr_active      (adm_thr_active),
      .sched_running       (sched_running),
      .sched_slot          (sched_slot),
      .ing_free_count      (ing_free_count),
      .ing_ev_rx_frame     (ing_ev_rx_frame),
      .ing_ev_rx_bytes     (ing_ev_rx_bytes),
      .ing_ev_drop         (ing_ev_drop),
      .adm_ev_xoff_rise    (adm_ev_xoff_rise),
      .rd_ev_tx_frame      (rd_ev_tx_frame),
      .rd_ev_tx_bytes      (rd_ev_tx_bytes),
      .rd_ev_trunc         (rd_ev_trunc),
      .drn_ev_rewind       (drn_ev_rewind),
      .drn_ev_starved      (drn_ev_starved),
      .sched_ev_commit     (sched_ev_commit),
      .sched_ev_dup_row    (sched_ev_dup_row)
  );

endmodule
