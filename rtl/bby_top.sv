// Banbury-JB downlink fronthaul jitter buffer
//
// Two MAC ports feed parsers that pack payload into the shared cell buffer.
// Fragments are joined into whole messages on their way to the window.
// Window, reorder and playout decide per stream what fills each sample
// position, unpack turns cells into samples, and the radio side resamples
// and strobes every stream into the up-converter on its own air time.
module bby_top
  import bby_pkg::*;
(
    // Packet clock domain
    input  logic                                 clk_pkt_i,
    input  logic                                 rst_pkt_ni,
    // Radio clock domain
    input  logic                                 clk_radio_i,
    input  logic                                 rst_radio_ni,
    // MAC port 0
    input  logic [AXIS_DATA_W-1:0]               mac0_tdata_i,
    input  logic [AXIS_KEEP_W-1:0]               mac0_tkeep_i,
    input  logic                                 mac0_tlast_i,
    input  logic                                 mac0_tuser_i,
    input  logic                                 mac0_tvalid_i,
    output logic                                 mac0_tready_o,
    // MAC port 1
    input  logic [AXIS_DATA_W-1:0]               mac1_tdata_i,
    input  logic [AXIS_KEEP_W-1:0]               mac1_tkeep_i,
    input  logic                                 mac1_tlast_i,
    input  logic                                 mac1_tuser_i,
    input  logic                                 mac1_tvalid_i,
    output logic                                 mac1_tready_o,
    // APB4 control
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic [           15:0]               paddr_i,
    input  logic [           31:0]               pwdata_i,
    input  logic [            3:0]               pstrb_i,
    input  logic [            2:0]               pprot_i,
    output logic [           31:0]               prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    // Timing unit
    input  logic                                 frame_pulse_i,
    input  logic [  TOD_SEC_W-1:0]               tod_sec_i,
    input  logic [ TOD_NSEC_W-1:0]               tod_nsec_i,
    // Up-converter
    output logic [NUM_STREAMS-1:0]               duc_valid_o,
    output logic [NUM_STREAMS-1:0][SAMPLE_W-1:0] duc_i_o,
    output logic [NUM_STREAMS-1:0][SAMPLE_W-1:0] duc_q_o,
    // Interrupt
    output logic                                 irq_o
);

  localparam int unsigned RETURN_PORTS = 6;
  localparam int unsigned RETURN_PARSER0 = 0;
  localparam int unsigned RETURN_WINDOW = 2;
  localparam int unsigned RETURN_PLAYOUT = 3;
  localparam int unsigned RETURN_UNPACK = 4;
  localparam int unsigned RETURN_REASSEMBLY = 5;

  // Resets
  logic rst_pkt_n;
  logic rst_radio_n;

  bby_sync_reset u_sync_reset_pkt (
      .clk_i (clk_pkt_i),
      .rst_ni(rst_pkt_ni),
      .rst_no(rst_pkt_n)
  );

  bby_sync_reset u_sync_reset_radio (
      .clk_i (clk_radio_i),
      .rst_ni(rst_radio_ni),
      .rst_no(rst_radio_n)
  );

  // Registers
  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg;
  logic [NUM_STREAMS-1:0] stream_enable;
  eaxc_entry_t [NUM_PORTS-1:0][EAXC_TABLE_ENTRIES-1:0] eaxc_table;
  coef_t [COEF_SETS-1:0][TAPS_MAX-1:0] coef;
  logic [COEF_SETS-1:0][TAP_W:0] tap_count;
  period_t period_value;
  logic period_update;
  frame_t frame_load_value;
  logic frame_load_update;
  logic timebase_update_busy;
  logic high_water_clear;
  logic reassembly;
  logic [REASM_TIMEOUT_W-1:0] reassembly_timeout;

  // Switch armed by the registers
  logic [NUM_STREAMS-1:0] switch_armed;
  switch_cfg_t [NUM_STREAMS-1:0] switch_cfg;
  frame_t [NUM_STREAMS-1:0] switch_frame;
  logic [NUM_STREAMS-1:0] switch_taken;

  // Time base seen by the packet side
  time_t time_now;
  epoch_t epoch;
  logic [TOD_SEC_W-1:0] tod_sec_captured;
  logic [TOD_NSEC_W-1:0] tod_nsec_captured;
  logic radio_in_reset;

  // Parsers
  logic [NUM_PORTS-1:0][AXIS_DATA_W-1:0] mac_tdata;
  logic [NUM_PORTS-1:0][AXIS_KEEP_W-1:0] mac_tkeep;
  logic [NUM_PORTS-1:0] mac_tlast;
  logic [NUM_PORTS-1:0] mac_tuser;
  logic [NUM_PORTS-1:0] mac_tvalid;
  logic [NUM_PORTS-1:0] mac_tready;

  logic [NUM_PORTS-1:0] alloc_valid;
  cell_t [NUM_PORTS-1:0] alloc_cell;
  logic [NUM_PORTS-1:0] alloc_ready;
  logic [NUM_PORTS-1:0] cell_wr_valid;
  cell_write_t [NUM_PORTS-1:0] cell_wr;
  logic [NUM_PORTS-1:0] cell_wr_ready;
  logic [NUM_PORTS-1:0] frag_valid;
  frag_desc_t [NUM_PORTS-1:0] frag;
  logic [NUM_PORTS-1:0] frag_ready;

  // Reassembly
  logic [NUM_PORTS-1:0] desc_valid;
  msg_desc_t [NUM_PORTS-1:0] desc;
  logic [NUM_PORTS-1:0] desc_ready;
  logic join_valid;
  link_write_t join_write;
  logic join_ready;
  logic reasm_event_valid;
  stream_t reasm_event_stream;
  reasm_event_e reasm_event;
  logic [NUM_STREAMS-1:0] reasm_busy;
  logic [NUM_STREAMS-1:0] stop_busy;
  logic [NUM_PORTS-1:0] rx_outcome_valid;
  rx_outcome_e [NUM_PORTS-1:0] rx_outcome;

  // Payload protection
  ecc_inject_t ecc_inject;
  ecc_inject_t [NUM_PORTS-1:0] port_inject;
  logic [NUM_PORTS-1:0] inject_taken;
  logic [NUM_PORTS-1:0] inject_done;
  logic [NUM_PORTS-1:0] inject_missed;
  logic [ECC_COUNT_W-1:0] ecc_corrected;
  logic [ECC_COUNT_W-1:0] ecc_uncorrectable;
  logic ecc_log_valid;
  ecc_log_t ecc_log;
  logic ecc_zeroed_valid;
  stream_t ecc_zeroed_stream;
  logic [LANE_W:0] ecc_zeroed_count;

  // Chain returns
  logic [RETURN_PORTS-1:0] ret_valid;
  chain_t [RETURN_PORTS-1:0] ret_chain;
  logic [RETURN_PORTS-1:0] ret_ready;

  // Cell reads
  logic rd_req_valid;
  cell_t rd_req_cell;
  logic rd_req_ready;
  logic rd_rsp_valid;
  cell_read_rsp_t rd_rsp;
  logic [CELL_COUNT_W-1:0] free_count;
  logic [CELL_COUNT_W-1:0] high_water;

  // Window and reorder
  logic ins_valid;
  insert_req_t ins_req;
  logic ins_ready;
  logic ins_rsp_valid;
  insert_rsp_t ins_rsp;
  logic class_valid;
  stream_t class_stream;
  arrival_class_e class_kind;
  logic [NUM_STREAMS-1:0] window_busy;
  logic [NUM_STREAMS-1:0] stream_active;

  // Playout
  logic dec_valid;
  decide_req_t dec_req;
  logic dec_ready;
  logic dec_rsp_valid;
  decide_rsp_t dec_rsp;
  logic cmd_valid;
  stream_t cmd_stream;
  run_cmd_t cmd;
  logic [NUM_STREAMS-1:0] cmd_room;
  logic [NUM_STREAMS-1:0] unpack_drop;
  logic [NUM_STREAMS-1:0] unpack_idle;
  logic zero_valid;
  stream_t zero_stream;
  logic [INDEX_W-1:0] zero_count;
  logic discard_valid;
  stream_t discard_stream;
  logic [NUM_STREAMS-1:0] stream_stopped;
  logic [NUM_STREAMS-1:0] radio_run;
  logic [NUM_STREAMS-1:0] radio_run_ack;

  // Sample FIFOs
  logic fifo_wr_valid;
  stream_t fifo_wr_stream;
  sample_word_t fifo_wr_word;
  logic [NUM_STREAMS-1:0][$clog2(CDC_FIFO_WORDS):0] fifo_free;
  logic [NUM_STREAMS-1:0] fifo_rd_valid;
  sample_word_t [NUM_STREAMS-1:0] fifo_rd_word;
  logic [NUM_STREAMS-1:0] fifo_rd_ready;
  logic [NUM_STREAMS-1:0] fifo_flush;

  // Radio side
  logic [NUM_STREAMS-1:0] run_radio;
  logic [NUM_STREAMS-1:0] run_ack_radio;
  logic pkt_in_reset;
  time_t radio_cycle;
  frame_t radio_frame;
  period_t radio_period;
  logic radio_frame_start;
  period_t period_radio;
  logic period_radio_valid;
  frame_t frame_load_radio;
  logic frame_load_radio_valid;
  radio_event_t [NUM_STREAMS-1:0] radio_event;
  radio_event_t [NUM_STREAMS-1:0] radio_event_pkt;
  stream_cfg_t [NUM_STREAMS-1:0] shadow_cfg;
  logic [NUM_STREAMS-1:0] src_run;
  logic [NUM_STREAMS-1:0] src_clear;
  logic block_valid;
  block_out_t block;
  logic [NUM_STREAMS-1:0][RATIO_W-1:0] obuf_release;
  logic [NUM_STREAMS-1:0] skip_req;
  logic [NUM_STREAMS-1:0] skip_short;
  logic [NUM_STREAMS-1:0] skip_done;
  logic [NUM_STREAMS-1:0] grant_notice;

  // Switch on the radio side
  logic [NUM_STREAMS-1:0] switch_arm_radio;
  switch_cfg_t [NUM_STREAMS-1:0] src_switch_cfg;
  logic [NUM_STREAMS-1:0] src_switch_armed;
  logic [NUM_STREAMS-1:0] grant_switched;

  // MAC ports as arrays
  assign mac_tdata     = {mac1_tdata_i, mac0_tdata_i};
  assign mac_tkeep     = {mac1_tkeep_i, mac0_tkeep_i};
  assign mac_tlast     = {mac1_tlast_i, mac0_tlast_i};
  assign mac_tuser     = {mac1_tuser_i, mac0_tuser_i};
  assign mac_tvalid    = {mac1_tvalid_i, mac0_tvalid_i};
  assign mac0_tready_o = mac_tready[0];
  assign mac1_tready_o = mac_tready[1];

  // Parsers, the injection offered to the named port only
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_inject[port]     = ecc_inject;
      port_inject[port].arm = ecc_inject.arm && (ecc_inject.port == PORT_W'(port));
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    bby_rx_parse u_rx_parse (
        .clk_i          (clk_pkt_i),
        .rst_ni         (rst_pkt_n),
        .s_axis_tdata_i (mac_tdata[port]),
        .s_axis_tkeep_i (mac_tkeep[port]),
        .s_axis_tlast_i (mac_tlast[port]),
        .s_axis_tuser_i (mac_tuser[port]),
        .s_axis_tvalid_i(mac_tvalid[port]),
        .s_axis_tready_o(mac_tready[port]),
        .eaxc_table_i   (eaxc_table[port]),
        .stream_cfg_i   (stream_cfg),
        .reassembly_i   (reassembly),
        .time_now_i     (time_now),
        .alloc_valid_i  (alloc_valid[port]),
        .alloc_cell_i   (alloc_cell[port]),
        .alloc_ready_o  (alloc_ready[port]),
        .cell_wr_valid_o(cell_wr_valid[port]),
        .cell_wr_o      (cell_wr[port]),
        .cell_wr_ready_i(cell_wr_ready[port]),
        .drop_valid_o   (ret_valid[RETURN_PARSER0+port]),
        .drop_chain_o   (ret_chain[RETURN_PARSER0+port]),
        .drop_ready_i   (ret_ready[RETURN_PARSER0+port]),
        .desc_valid_o   (frag_valid[port]),
        .desc_o         (frag[port]),
        .desc_ready_i   (frag_ready[port]),
        .outcome_valid_o(rx_outcome_valid[port]),
        .outcome_o      (rx_outcome[port]),
        .inject_i       (port_inject[port]),
        .inject_taken_o (inject_taken[port]),
        .inject_done_o  (inject_done[port]),
        .inject_missed_o(inject_missed[port])
    );
  end

  // Fragments joined into messages
  bby_reassembly u_reassembly (
      .clk_i          (clk_pkt_i),
      .rst_ni         (rst_pkt_n),
      .timeout_i      (reassembly_timeout),
      .time_now_i     (time_now),
      .stream_active_i(stream_active),
      .frag_valid_i   (frag_valid),
      .frag_i         (frag),
      .frag_ready_o   (frag_ready),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .desc_ready_i   (desc_ready),
      .join_valid_o   (join_valid),
      .join_o         (join_write),
      .join_ready_i   (join_ready),
      .ret_valid_o    (ret_valid[RETURN_REASSEMBLY]),
      .ret_chain_o    (ret_chain[RETURN_REASSEMBLY]),
      .ret_ready_i    (ret_ready[RETURN_REASSEMBLY]),
      .event_valid_o  (reasm_event_valid),
      .event_stream_o (reasm_event_stream),
      .event_o        (reasm_event),
      .busy_o         (reasm_busy)
  );

  // Cell buffer
  bby_cellmgr #(
      .RETURN_PORTS(RETURN_PORTS)
  ) u_cellmgr (
      .clk_i              (clk_pkt_i),
      .rst_ni             (rst_pkt_n),
      .alloc_valid_o      (alloc_valid),
      .alloc_cell_o       (alloc_cell),
      .alloc_ready_i      (alloc_ready),
      .wr_valid_i         (cell_wr_valid),
      .wr_i               (cell_wr),
      .wr_ready_o         (cell_wr_ready),
      .join_valid_i       (join_valid),
      .join_i             (join_write),
      .join_ready_o       (join_ready),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_cell_i      (rd_req_cell),
      .rd_req_ready_o     (rd_req_ready),
      .rd_rsp_valid_o     (rd_rsp_valid),
      .rd_rsp_o           (rd_rsp),
      .ret_valid_i        (ret_valid),
      .ret_chain_i        (ret_chain),
      .ret_ready_o        (ret_ready),
      .free_count_o       (free_count),
      .high_water_o       (high_water),
      .high_water_clear_i (high_water_clear),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ecc_log_valid_o    (ecc_log_valid),
      .ecc_log_o          (ecc_log)
  );

  // Arrival classification
  bby_window u_window (
      .clk_i          (clk_pkt_i),
      .rst_ni         (rst_pkt_n),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_ready_o   (desc_ready),
      .stream_cfg_i   (stream_cfg),
      .stream_active_i(stream_active),
      .epoch_i        (epoch),
      .switch_armed_i (switch_armed),
      .switch_cfg_i   (switch_cfg),
      .switch_frame_i (switch_frame),
      .switch_taken_i (switch_taken),
      .ins_valid_o    (ins_valid),
      .ins_o          (ins_req),
      .ins_ready_i    (ins_ready),
      .ins_rsp_valid_i(ins_rsp_valid),
      .ins_rsp_i      (ins_rsp),
      .ret_valid_o    (ret_valid[RETURN_WINDOW]),
      .ret_chain_o    (ret_chain[RETURN_WINDOW]),
      .ret_ready_i    (ret_ready[RETURN_WINDOW]),
      .class_valid_o  (class_valid),
      .class_stream_o (class_stream),
      .class_o        (class_kind),
      .busy_o         (window_busy)
  );

  // Sequence windows
  bby_reorder u_reorder (
      .clk_i          (clk_pkt_i),
      .rst_ni         (rst_pkt_n),
      .ins_valid_i    (ins_valid),
      .ins_i          (ins_req),
      .ins_ready_o    (ins_ready),
      .ins_rsp_valid_o(ins_rsp_valid),
      .ins_rsp_o      (ins_rsp),
      .dec_valid_i    (dec_valid),
      .dec_i          (dec_req),
      .dec_ready_o    (dec_ready),
      .dec_rsp_valid_o(dec_rsp_valid),
      .dec_rsp_o      (dec_rsp)
  );

  // Playout decisions and stream stop
  bby_playout u_playout (
      .clk_i           (clk_pkt_i),
      .rst_ni          (rst_pkt_n),
      .stream_cfg_i    (stream_cfg),
      .stream_enable_i (stream_enable),
      .epoch_i         (epoch),
      .time_now_i      (time_now),
      .switch_armed_i  (switch_armed),
      .switch_cfg_i    (switch_cfg),
      .switch_frame_i  (switch_frame),
      .dec_valid_o     (dec_valid),
      .dec_o           (dec_req),
      .dec_ready_i     (dec_ready),
      .dec_rsp_valid_i (dec_rsp_valid),
      .dec_rsp_i       (dec_rsp),
      .cmd_valid_o     (cmd_valid),
      .cmd_stream_o    (cmd_stream),
      .cmd_o           (cmd),
      .cmd_room_i      (cmd_room),
      .ret_valid_o     (ret_valid[RETURN_PLAYOUT]),
      .ret_chain_o     (ret_chain[RETURN_PLAYOUT]),
      .ret_ready_i     (ret_ready[RETURN_PLAYOUT]),
      .zero_valid_o    (zero_valid),
      .zero_stream_o   (zero_stream),
      .zero_count_o    (zero_count),
      .discard_valid_o (discard_valid),
      .discard_stream_o(discard_stream),
      .unpack_drop_o   (unpack_drop),
      .unpack_idle_i   (unpack_idle),
      .window_busy_i   (stop_busy),
      .radio_run_o     (radio_run),
      .radio_run_ack_i (radio_run_ack),
      .stream_active_o (stream_active),
      .stream_stopped_o(stream_stopped)
  );

  // A stop flushes reorder only once neither unit holds a message of the stream
  assign stop_busy = window_busy | reasm_busy;

  // Cells to samples
  bby_unpack u_unpack (
      .clk_i              (clk_pkt_i),
      .rst_ni             (rst_pkt_n),
      .cmd_valid_i        (cmd_valid),
      .cmd_stream_i       (cmd_stream),
      .cmd_i              (cmd),
      .cmd_room_o         (cmd_room),
      .drop_i             (unpack_drop),
      .idle_o             (unpack_idle),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_cell_o      (rd_req_cell),
      .rd_req_ready_i     (rd_req_ready),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .ret_valid_o        (ret_valid[RETURN_UNPACK]),
      .ret_chain_o        (ret_chain[RETURN_UNPACK]),
      .ret_ready_i        (ret_ready[RETURN_UNPACK]),
      .fifo_wr_valid_o    (fifo_wr_valid),
      .fifo_wr_stream_o   (fifo_wr_stream),
      .fifo_wr_word_o     (fifo_wr_word),
      .fifo_free_i        (fifo_free),
      .ecc_zeroed_valid_o (ecc_zeroed_valid),
      .ecc_zeroed_stream_o(ecc_zeroed_stream),
      .ecc_zeroed_count_o (ecc_zeroed_count)
  );

  // Clock domain crossing
  bby_cdc u_cdc (
      .clk_pkt_i               (clk_pkt_i),
      .rst_pkt_ni              (rst_pkt_n),
      .clk_radio_i             (clk_radio_i),
      .rst_radio_ni            (rst_radio_n),
      .fifo_wr_valid_i         (fifo_wr_valid),
      .fifo_wr_stream_i        (fifo_wr_stream),
      .fifo_wr_word_i          (fifo_wr_word),
      .fifo_free_o             (fifo_free),
      .fifo_rd_valid_o         (fifo_rd_valid),
      .fifo_rd_word_o          (fifo_rd_word),
      .fifo_rd_ready_i         (fifo_rd_ready),
      .fifo_flush_i            (fifo_flush),
      .run_pkt_i               (radio_run),
      .run_ack_pkt_o           (radio_run_ack),
      .run_radio_o             (run_radio),
      .run_ack_radio_i         (run_ack_radio),
      .switch_arm_pkt_i        (switch_armed),
      .switch_arm_radio_o      (switch_arm_radio),
      .radio_cycle_i           (radio_cycle),
      .radio_frame_i           (radio_frame),
      .radio_period_i          (radio_period),
      .radio_frame_start_i     (radio_frame_start),
      .tod_sec_i               (tod_sec_i),
      .tod_nsec_i              (tod_nsec_i),
      .time_now_o              (time_now),
      .epoch_o                 (epoch),
      .tod_sec_o               (tod_sec_captured),
      .tod_nsec_o              (tod_nsec_captured),
      .period_value_i          (period_value),
      .period_update_i         (period_update),
      .frame_load_value_i      (frame_load_value),
      .frame_load_update_i     (frame_load_update),
      .update_busy_o           (timebase_update_busy),
      .radio_event_i           (radio_event),
      .radio_event_o           (radio_event_pkt),
      .radio_in_reset_o        (radio_in_reset),
      .pkt_in_reset_o          (pkt_in_reset),
      .period_radio_o          (period_radio),
      .period_radio_valid_o    (period_radio_valid),
      .frame_load_radio_o      (frame_load_radio),
      .frame_load_radio_valid_o(frame_load_radio_valid)
  );

  // Radio time base
  bby_timebase u_timebase (
      .clk_i             (clk_radio_i),
      .rst_ni            (rst_radio_n),
      .frame_pulse_i     (frame_pulse_i),
      .period_i          (period_radio),
      .period_valid_i    (period_radio_valid),
      .frame_load_i      (frame_load_radio),
      .frame_load_valid_i(frame_load_radio_valid),
      .cycle_o           (radio_cycle),
      .frame_o           (radio_frame),
      .period_o          (radio_period),
      .frame_start_o     (radio_frame_start)
  );

  // Resampler
  bby_src u_src (
      .clk_i           (clk_radio_i),
      .rst_ni          (rst_radio_n),
      .fifo_valid_i    (fifo_rd_valid),
      .fifo_word_i     (fifo_rd_word),
      .fifo_ready_o    (fifo_rd_ready),
      .stream_cfg_i    (shadow_cfg),
      .stream_run_i    (src_run),
      .stream_clear_i  (src_clear),
      .switch_cfg_i    (src_switch_cfg),
      .switch_armed_i  (src_switch_armed),
      .coef_i          (coef),
      .tap_count_i     (tap_count),
      .block_valid_o   (block_valid),
      .block_o         (block),
      .obuf_release_i  (obuf_release),
      .skip_req_i      (skip_req),
      .skip_short_i    (skip_short),
      .skip_done_o     (skip_done),
      .grant_notice_o  (grant_notice),
      .grant_switched_o(grant_switched)
  );

  // Gain, cadence and alignment
  bby_align u_align (
      .clk_i           (clk_radio_i),
      .rst_ni          (rst_radio_n),
      .pkt_in_reset_i  (pkt_in_reset),
      .stream_cfg_i    (stream_cfg),
      .run_i           (run_radio),
      .run_ack_o       (run_ack_radio),
      .shadow_cfg_o    (shadow_cfg),
      .src_run_o       (src_run),
      .src_clear_o     (src_clear),
      .fifo_flush_o    (fifo_flush),
      .switch_arm_i    (switch_arm_radio),
      .switch_cfg_i    (switch_cfg),
      .switch_frame_i  (switch_frame),
      .switch_cfg_o    (src_switch_cfg),
      .switch_armed_o  (src_switch_armed),
      .frame_start_i   (radio_frame_start),
      .frame_i         (radio_frame),
      .period_i        (radio_period),
      .block_valid_i   (block_valid),
      .block_i         (block),
      .obuf_release_o  (obuf_release),
      .skip_req_o      (skip_req),
      .skip_short_o    (skip_short),
      .skip_done_i     (skip_done),
      .grant_notice_i  (grant_notice),
      .grant_switched_i(grant_switched),
      .duc_valid_o     (duc_valid_o),
      .duc_i_o         (duc_i_o),
      .duc_q_o         (duc_q_o),
      .event_o         (radio_event)
  );

  // Registers, counters and interrupts
  bby_csr u_csr (
      .clk_i                 (clk_pkt_i),
      .rst_ni                (rst_pkt_n),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .stream_cfg_o          (stream_cfg),
      .stream_enable_o       (stream_enable),
      .eaxc_table_o          (eaxc_table),
      .coef_o                (coef),
      .tap_count_o           (tap_count),
      .period_value_o        (period_value),
      .period_update_o       (period_update),
      .frame_load_value_o    (frame_load_value),
      .frame_load_update_o   (frame_load_update),
      .timebase_update_busy_i(timebase_update_busy),
      .epoch_i               (epoch),
      .time_now_i            (time_now),
      .tod_sec_i             (tod_sec_captured),
      .tod_nsec_i            (tod_nsec_captured),
      .stream_stopped_i      (stream_stopped),
      .rx_outcome_valid_i    (rx_outcome_valid),
      .rx_outcome_i          (rx_outcome),
      .class_valid_i         (class_valid),
      .class_stream_i        (class_stream),
      .class_i               (class_kind),
      .zero_valid_i          (zero_valid),
      .zero_stream_i         (zero_stream),
      .zero_count_i          (zero_count),
      .discard_valid_i       (discard_valid),
      .discard_stream_i      (discard_stream),
      .radio_event_i         (radio_event_pkt),
      .free_count_i          (free_count),
      .high_water_i          (high_water),
      .high_water_clear_o    (high_water_clear),
      .reassembly_o          (reassembly),
      .reassembly_timeout_o  (reassembly_timeout),
      .reasm_event_valid_i   (reasm_event_valid),
      .reasm_event_stream_i  (reasm_event_stream),
      .reasm_event_i         (reasm_event),
      .ecc_corrected_i       (ecc_corrected),
      .ecc_uncorrectable_i   (ecc_uncorrectable),
      .ecc_log_valid_i       (ecc_log_valid),
      .ecc_log_i             (ecc_log),
      .ecc_zeroed_valid_i    (ecc_zeroed_valid),
      .ecc_zeroed_stream_i   (ecc_zeroed_stream),
      .ecc_zeroed_count_i    (ecc_zeroed_count),
      .ecc_inject_o          (ecc_inject),
      .inject_taken_i        (inject_taken),
      .inject_done_i         (inject_done),
      .inject_missed_i       (inject_missed),
      .radio_in_reset_i      (radio_in_reset),
      .switch_armed_o        (switch_armed),
      .switch_cfg_o          (switch_cfg),
      .switch_frame_o        (switch_frame),
      .switch_taken_o        (switch_taken),
      .irq_o                 (irq_o)
  );

endmodule
