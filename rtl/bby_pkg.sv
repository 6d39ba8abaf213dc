// Banbury-JB shared widths, types and constants
package bby_pkg;

  // Streams and ports
  localparam int unsigned NUM_STREAMS = 8;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_W = 1;

  // MAC stream
  localparam int unsigned AXIS_DATA_W = 64;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int unsigned ETH_MTU_BYTES = 1500;
  localparam logic [15:0] ETHERTYPE_ECPRI = 16'hAEFE;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam int unsigned EAXC_TABLE_ENTRIES = 16;
  localparam int unsigned EAXC_INDEX_W = 4;
  localparam int unsigned EAXC_W = 16;

  // Cell buffer
  localparam int unsigned CELL_COUNT = 8192;
  localparam int unsigned CELL_W = 13;
  localparam int unsigned CELL_COUNT_W = 14;
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned CELL_DATA_W = CELL_BYTES * 8;
  localparam int unsigned CHAIN_LEN_W = 10;
  localparam int unsigned MAX_FRAME_CELLS = 24;
  localparam int unsigned MAX_MSG_CELLS = 543;
  localparam int unsigned LINK_BYTES_W = 7;
  localparam int unsigned BANK_COUNT = 8;
  localparam int unsigned BANK_GROUPS = 2;
  localparam int unsigned BANK_DEPTH = 4096;
  localparam int unsigned BANK_ADDR_W = 12;
  localparam int unsigned BANK_DATA_W = 128;
  localparam int unsigned RAM_READ_LATENCY = 2;

  // Payload protection, one code word per bank word
  localparam int unsigned CELL_WORDS = CELL_DATA_W / BANK_DATA_W;
  localparam int unsigned WORD_INDEX_W = 2;
  localparam int unsigned CHECK_W = 9;
  localparam int unsigned CODE_W = BANK_DATA_W + CHECK_W;
  localparam int unsigned CODE_BIT_W = 8;
  localparam int unsigned CELL_INDEX_W = 5;
  localparam int unsigned ECC_COUNT_W = 3;

  // Fragment reassembly
  localparam int unsigned SUBSEQ_W = 5;
  localparam int unsigned MAX_FRAGMENTS = 32;
  localparam int unsigned REASM_ENTRIES = 16;
  localparam int unsigned REASM_ENTRY_W = 4;
  localparam int unsigned FRAG_BYTES_W = 11;
  localparam int unsigned MSG_BYTES_W = 16;
  localparam int unsigned MAX_MSG_SAMPLES = 8191;
  localparam int unsigned REASM_TIMEOUT_W = 24;
  localparam int unsigned REASM_TIMEOUT_RESET = 49152;
  localparam int unsigned REASM_STALE_DISTANCE = 64;

  // Sequence window
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned WINDOW_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned ANCHOR_BEHIND = 27;

  // Time base, all times in radio cycles
  localparam int unsigned TIME_W = 40;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned INDEX_W = 24;
  localparam int unsigned COUNT_W = 13;
  localparam int unsigned LIMIT_W = 24;
  localparam int unsigned TA_W = 24;
  localparam int unsigned TOD_SEC_W = 48;
  localparam int unsigned TOD_NSEC_W = 32;

  // Timing rules, in radio cycles
  localparam int unsigned D_ALIGN = 64;
  localparam int unsigned ZERO_FILL_GUARD = 128;
  localparam int unsigned LATE_MIN = 2048;
  localparam int unsigned ZERO_RUN_MAX = 1024;
  localparam int unsigned ARM_LEAD_FRAMES = 2;
  localparam int unsigned FRAME_DELTA_W = 12;
  localparam int unsigned AIRTIME_LATENCY = 4;

  // Samples
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;

  // Resampler
  localparam int unsigned RATIO_W = 4;
  localparam int unsigned RATIO_MAX = 8;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned TAPS_MAX = 48;
  localparam int unsigned TAP_W = 6;
  localparam int unsigned COEF_SETS = 8;
  localparam int unsigned COEF_SET_W = 3;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned GAIN_W = 18;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = 18'h20000;
  localparam int unsigned K_W = 6;
  localparam int unsigned OBUF_DEPTH = 32;
  localparam int unsigned ALIGN_GAIN_LATENCY = 8;
  localparam int unsigned SRC_LATENCY = 8;
  localparam int unsigned CDC_FIFO_WORDS = 16;

  // Registers
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;
  localparam int unsigned STREAM_REG_W = 3;
  localparam int unsigned COUNTER_W = 48;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [RATIO_W-1:0] ratio_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    RATE_122M88 = 2'd0,
    RATE_61M44  = 2'd1,
    RATE_30M72  = 2'd2
  } rate_e;

  typedef enum logic [1:0] {
    PACK_16BIT = 2'd0,
    PACK_BFP9  = 2'd1,
    PACK_BFP12 = 2'd2
  } packing_e;

  // One class per arrival that reaches the window
  typedef enum logic [2:0] {
    CLASS_ON_TIME   = 3'd0,
    CLASS_EARLY     = 3'd1,
    CLASS_LATE      = 3'd2,
    CLASS_DUPLICATE = 3'd3,
    CLASS_OUTSIDE   = 3'd4,
    CLASS_DISABLED  = 3'd5,
    CLASS_MISPLACED = 3'd6
  } arrival_class_e;
  localparam int unsigned ARRIVAL_CLASSES = 7;

  // Parser outcome per frame
  typedef enum logic [2:0] {
    RX_ACCEPTED     = 3'd0,
    RX_BAD_FCS      = 3'd1,
    RX_MALFORMED    = 3'd2,
    RX_UNKNOWN_EAXC = 3'd3,
    RX_FRAGMENTED   = 3'd4,
    RX_NO_CELL      = 3'd5,
    RX_NOT_ECPRI    = 3'd6
  } rx_outcome_e;
  localparam int unsigned RX_OUTCOMES = 7;

  // Reassembly events counted per stream
  typedef enum logic [1:0] {
    REASM_NONE          = 2'd0,
    REASM_DONE          = 2'd1,
    REASM_FRAGMENT_DROP = 2'd2,
    REASM_ENTRY_DROP    = 2'd3
  } reasm_event_e;

  // Reorder verdict on an insert
  typedef enum logic [1:0] {
    VERDICT_INSERTED  = 2'd0,
    VERDICT_DUPLICATE = 2'd1,
    VERDICT_OUTSIDE   = 2'd2
  } verdict_e;

  // Playout decision outcome
  typedef enum logic [1:0] {
    DECIDE_NONE    = 2'd0,
    DECIDE_RELEASE = 2'd1,
    DECIDE_ZERO    = 2'd2,
    DECIDE_DISCARD = 2'd3
  } decide_e;

  typedef enum logic {
    RUN_DATA = 1'b0,
    RUN_ZERO = 1'b1
  } run_kind_e;

  // Cells of one message, head first
  typedef struct packed {
    cell_t                  head;
    cell_t                  tail;
    logic [CHAIN_LEN_W-1:0] length;
  } chain_t;

  // Where and what a message holds
  typedef struct packed {
    frame_t   frame;
    index_t   index;
    count_t   count;
    packing_e packing;
    chain_t   chain;
  } msg_body_t;

  // Parser to window
  typedef struct packed {
    stream_t   stream;
    seq_t      seq;
    time_t     arrival;
    msg_body_t body;
  } msg_desc_t;

  // Parser to reassembly. A whole message has fragment clear; a fragment
  // carries its subsequence and E, and only subsequence 0 has a valid
  // frame, index, count and packing.
  typedef struct packed {
    logic                    fragment;
    logic                    last;
    logic [SUBSEQ_W-1:0]     subseq;
    logic [FRAG_BYTES_W-1:0] bytes;
    msg_desc_t               msg;
  } frag_desc_t;

  // Reassembly to cell manager, one join: link of a fragment's tail cell
  typedef struct packed {
    cell_t                   cell_id;
    cell_t                   next;
    logic [LINK_BYTES_W-1:0] bytes;
  } link_write_t;

  // Window to reorder
  typedef struct packed {
    stream_t   stream;
    seq_t      seq;
    msg_body_t body;
  } insert_req_t;

  typedef struct packed {
    stream_t  stream;
    verdict_e verdict;
    chain_t   chain;
  } insert_rsp_t;

  // Playout to reorder, decide what fills the cursor
  typedef struct packed {
    stream_t            stream;
    frame_t             frame;
    index_t             index;
    logic [INDEX_W-1:0] ready_count;
    logic               stopping;
  } decide_req_t;

  typedef struct packed {
    stream_t            stream;
    decide_e            outcome;
    logic [INDEX_W-1:0] zero_count;
    msg_body_t          body;
    logic               empty;
  } decide_rsp_t;

  // Playout to unpack
  typedef struct packed {
    run_kind_e kind;
    logic      start_of_frame;
    logic      switch_flag;
    count_t    count;
    packing_e  packing;
    chain_t    chain;
  } run_cmd_t;

  // Parser to cell manager, each word with its check bits
  typedef struct packed {
    cell_t                             cell_id;
    logic                              has_next;
    cell_t                             next;
    logic [CELL_WORDS-1:0][CODE_W-1:0] code;
  } cell_write_t;

  // Unpack read response, corrected, with the words that could not be
  typedef struct packed {
    cell_t                   next;
    logic [LINK_BYTES_W-1:0] bytes;
    logic [CELL_WORDS-1:0]   poison;
    logic [CELL_DATA_W-1:0] data;
  } cell_read_rsp_t;

  // First uncorrectable word of a cell read
  typedef struct packed {
    logic                    group;
    logic [BANK_ADDR_W-1:0]  row;
    logic [WORD_INDEX_W-1:0] word;
    logic [CHECK_W-1:0]      syndrome;
  } ecc_log_t;

  // Registers to parser, one armed flip
  typedef struct packed {
    logic                    arm;
    logic                    port;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic [WORD_INDEX_W-1:0] word;
    logic                    double_flip;
    logic [CODE_BIT_W-1:0]   bit_b;
    logic [CODE_BIT_W-1:0]   bit_a;
  } ecc_inject_t;

  // Four samples across the crossing
  typedef struct packed {
    logic [LANES-1:0]               start_of_frame;
    logic [LANES-1:0]               switch_flag;
    logic [LANES-1:0][SAMPLE_W-1:0] i_sample;
    logic [LANES-1:0][SAMPLE_W-1:0] q_sample;
  } sample_word_t;

  // Resampler to aligner, one block of L outputs
  typedef struct packed {
    stream_t                         stream;
    ratio_t                          count;
    logic                            start_of_frame;
    logic                            switched;
    logic [RATIO_MAX-1:0][ACC_W-1:0] i_sum;
    logic [RATIO_MAX-1:0][ACC_W-1:0] q_sum;
  } block_out_t;

  // One eAxC lookup entry of a port
  typedef struct packed {
    logic              valid;
    logic [EAXC_W-1:0] eaxc;
    stream_t           stream;
  } eaxc_entry_t;

  // Radio-side events counted by the registers, one bit per kind
  typedef struct packed {
    logic switch_taken;
    logic arm_missed;
    logic align_error;
    logic saturated;
    logic last_guard;
  } radio_event_t;
  localparam int unsigned RADIO_EVENTS = 5;

  // Per-stream configuration held by the registers
  typedef struct packed {
    rate_e                 rate;
    packing_e              packing;
    ratio_t                interp;
    ratio_t                decim;
    logic [COEF_SET_W-1:0] coef_set;
    logic [PHASE_W-1:0]    phase;
    logic [K_W-1:0]        delay_drop;
    logic [LIMIT_W-1:0]    early_limit;
    logic [LIMIT_W-1:0]    late_limit;
    logic [TA_W-1:0]       timing_advance;
    frame_t                arm_frame;
    logic [GAIN_W-1:0]     gain;
  } stream_cfg_t;

  // Fields that a hitless switch replaces
  typedef struct packed {
    rate_e                 rate;
    ratio_t                interp;
    ratio_t                decim;
    logic [COEF_SET_W-1:0] coef_set;
    logic [PHASE_W-1:0]    phase;
    logic [GAIN_W-1:0]     gain;
  } switch_cfg_t;

  // Latest frame epoch as seen by the packet side
  typedef struct packed {
    frame_t  frame;
    time_t   epoch;
    period_t period;
  } epoch_t;

  // Radio cycles per input sample, as a shift
  function automatic logic [2:0] rate_shift(rate_e rate);
    case (rate)
      RATE_61M44: rate_shift = 3'd3;
      RATE_30M72: rate_shift = 3'd4;
      default:    rate_shift = 3'd2;
    endcase
  endfunction

  // Frames are placed on the frame-number circle cut half a range behind the
  // frame now. Their order there is the order of their signed distances, and
  // we get it from three compares instead of two subtractions and a compare
  // in a row.
  function automatic logic at_or_after(frame_t frame, frame_t mark, frame_t now);
    frame_t cut;
    logic   frame_high;
    logic   mark_high;
    cut = now ^ (frame_t'(1) << (FRAME_W - 1));
    frame_high = frame >= cut;
    mark_high = mark >= cut;
    if (frame_high == mark_high) begin
      return frame >= mark;
    end
    return !frame_high;
  endfunction

endpackage
