package brg_pkg;

  // sizes
  localparam int NUM_PORTS = 4;
  localparam int NUM_STREAMS = 2;
  localparam int NUM_CLASSES = 8;
  localparam int NUM_VCS = 3;
  localparam int NUM_DATA_VCS = 2;
  localparam int NUM_FLOWS = 4096;
  localparam int NUM_PKT_IDS = 4096;
  localparam int INGRESS_FLITS = 256;
  localparam int INGRESS_VC_RESERVE = 16;
  localparam int EGRESS_FLITS = 192;
  localparam int HOSTTX_FLITS = 256;
  localparam int HOSTTX_CLASS_RESERVE = 16;
  localparam int EGRESS_RSP_RESERVE = 65;
  localparam int NUM_CTX = 256;
  localparam int POSTED_ENTRIES = 8192;
  localparam int UNEXP_ENTRIES = 8192;
  localparam int MATCH_BINS = 2048;
  localparam int CHAIN_LIMIT = 16;
  localparam int AGE_WALK_LIMIT = 16;
  localparam int MAX_PAYLOAD_FLITS = 64;
  localparam int MAX_PKT_FLITS = MAX_PAYLOAD_FLITS + 1;
  localparam int MAX_PAYLOAD_BYTES = 4096;
  localparam int ACK_PAIRS = 8;
  localparam int ACK_EVT_COOKIES = 7;
  localparam int ACK_REC_QUEUE = 8;
  localparam int INIT_REPEAT_CYCLES = 1024;
  localparam int CREDIT_RETURN_PENDING = 16;
  localparam int CREDIT_RETURN_CYCLES = 8;
  localparam int TIME_TICK_CYCLES = 1024;

  // widths
  localparam int FLIT_W = 512;
  localparam int KEEP_W = FLIT_W / 8;
  localparam int NID_W = 20;
  localparam int CLASS_W = 3;
  localparam int CTX_W = 16;
  localparam int RANK_W = 24;
  localparam int TAG_W = 32;
  localparam int OPCODE_W = 3;
  localparam int LEN_W = 13;
  localparam int COOKIE_W = 16;
  localparam int PKT_ID_W = 12;
  localparam int GEN_W = 4;
  localparam int SEQ_W = 32;
  localparam int HANDLE_W = 32;
  localparam int POST_COOKIE_W = 32;
  localparam int PORT_W = 2;
  localparam int VC_W = 2;
  localparam int FLOW_W = 12;
  localparam int TICKET_W = 8;
  localparam int CREDIT_W = 9;
  localparam int HINT_W = 8;
  localparam int INIT_SEQ_W = 4;
  localparam int BIN_W = 11;
  localparam int HDR_FIELDS_W = 256;
  localparam int CRC_W = 32;
  localparam int EVT_W = 128;
  localparam int CMD_W = 128;
  localparam int RCMD_W = 256;
  localparam int TIMER_W = 16;
  localparam int ORD_COUNT_W = PKT_ID_W + 1;

  // class map after reset, bit c set: class c on the response VC
  localparam logic [NUM_CLASSES-1:0] CLASS_VC_RESET = 8'hF0;

  // event source of the register block
  localparam logic [3:0] EVT_SOURCE_CSR = 4'd14;

  // virtual channels
  localparam logic [VC_W-1:0] VC_REQ = 2'd0;
  localparam logic [VC_W-1:0] VC_RSP = 2'd1;
  localparam logic [VC_W-1:0] VC_ACK = 2'd2;

  typedef enum logic [OPCODE_W-1:0] {
    OPC_DATA = 3'd0,
    OPC_MSG  = 3'd1
  } opcode_e;

  // link sideband of every flit
  typedef struct packed {
    logic            ctrl;
    logic [VC_W-1:0] vc;
    logic            head;
    logic            tail;
    logic            pool;
  } side_t;

  localparam logic POOL_RESERVED = 1'b0;
  localparam logic POOL_SHARED = 1'b1;

  // header flit fields, bits 255:0 of the flit
  typedef struct packed {
    logic [107:0]          rsvd;
    logic [NID_W-1:0]      dst_nid;
    logic [NID_W-1:0]      src_nid;
    logic [CLASS_W-1:0]    cls;
    logic                  ordered;
    logic [OPCODE_W-1:0]   opcode;
    logic [CTX_W-1:0]      ctx;
    logic [RANK_W-1:0]     rank;
    logic [TAG_W-1:0]      tag;
    logic [LEN_W-1:0]      len;
    logic [PKT_ID_W-1:0]   pkt_id;
    logic [GEN_W-1:0]      gen;
  } hdr_t;

  typedef struct packed {
    logic [PKT_ID_W-1:0] pkt_id;
    logic [GEN_W-1:0]    gen;
  } ack_pair_t;

  // ack flit fields, bits 255:0 of the flit
  typedef struct packed {
    logic [83:0]                    rsvd;
    logic [NID_W-1:0]               dst_nid;
    logic [NID_W-1:0]               src_nid;
    logic [3:0]                     count;
    ack_pair_t [ACK_PAIRS-1:0]      pairs;
  } ack_t;

  // header and ack flits: fields, then the header CRC, then zero
  localparam int CRC_LSB = HDR_FIELDS_W;

  // control flit, bits 255:0 of the flit, no CRC
  typedef struct packed {
    logic [201:0]                       rsvd;
    logic                               init;
    logic [INIT_SEQ_W-1:0]              init_seq;
    logic                               init_ack;
    logic [INIT_SEQ_W-1:0]              init_ack_seq;
    logic [HINT_W-1:0]                  hint;
    logic [CREDIT_W-1:0]                ret_shared;
    logic [NUM_VCS-1:0][CREDIT_W-1:0]   ret_rsv;
  } ctrl_t;

  // host injection command in tuser
  typedef struct packed {
    logic [NID_W-1:0]    dst_nid;
    logic [CLASS_W-1:0]  cls;
    logic                ordered;
    logic [CTX_W-1:0]    ctx;
    logic [RANK_W-1:0]   rank;
    logic [TAG_W-1:0]    tag;
    logic [OPCODE_W-1:0] opcode;
    logic [LEN_W-1:0]    len;
    logic [COOKIE_W-1:0] cookie;
  } cmd_t;

  typedef enum logic [2:0] {
    MST_NONE        = 3'd0,
    MST_MATCHED     = 3'd1,
    MST_UNEXPECTED  = 3'd2,
    MST_HANDED_OFF  = 3'd3,
    MST_NOT_MATCHED = 3'd4
  } match_status_e;

  // host ejection header beat
  typedef struct packed {
    logic [FLIT_W-HDR_FIELDS_W-3-HANDLE_W-1:0] rsvd;
    logic [HANDLE_W-1:0]                       handle;
    match_status_e                             status;
    hdr_t                                      hdr;
  } eject_hdr_t;

  // host receive command channel
  typedef enum logic [2:0] {
    RCMD_POST        = 3'd0,
    RCMD_CANCEL      = 3'd1,
    RCMD_CTX_ENABLE  = 3'd2,
    RCMD_CTX_DISABLE = 3'd3,
    RCMD_RESUME_CTX  = 3'd4,
    RCMD_RESUME_FLOW = 3'd5
  } rcmd_op_e;

  // resume of a flow: destination NID in rank[19:0], class in tag[2:0]
  // enable: initial post sequence in cookie
  typedef struct packed {
    logic [95:0]              rsvd_high;
    logic [TAG_W-1:0]         mask;
    logic [17:0]              rsvd;
    logic                     repin;
    logic                     any_src;
    logic                     any_tag;
    logic [CTX_W-1:0]         ctx;
    logic [RANK_W-1:0]        rank;
    logic [TAG_W-1:0]         tag;
    logic [POST_COOKIE_W-1:0] cookie;
    rcmd_op_e                 op;
  } rcmd_t;

  // events
  typedef enum logic [3:0] {
    EVT_ACK           = 4'd0,
    EVT_TIMEOUT       = 4'd1,
    EVT_MATCH         = 4'd2,
    EVT_HANDOFF       = 4'd3,
    EVT_HANDOFF_DONE  = 4'd4,
    EVT_DISABLE_DONE  = 4'd5,
    EVT_RESUME_DONE   = 4'd6,
    EVT_POST_REJECTED = 4'd7,
    EVT_CANCEL_DONE   = 4'd8,
    EVT_CANCEL_MISS   = 4'd9,
    EVT_PORT_DOWN     = 4'd10,
    EVT_PORT_UP       = 4'd11,
    EVT_ERROR         = 4'd12
  } evt_type_e;

  typedef enum logic [7:0] {
    ERR_HDR_CRC       = 8'd1,
    ERR_DST_NID       = 8'd2,
    ERR_OVERRUN       = 8'd3,
    ERR_FRAMING       = 8'd4,
    ERR_LEN_MISMATCH  = 8'd5,
    ERR_FROZEN_DROP   = 8'd6,
    ERR_PIN_DOWN_DROP = 8'd7,
    ERR_BAD_OPCODE    = 8'd8,
    ERR_BAD_COMMAND   = 8'd9,
    ERR_CTX_STATE     = 8'd10,
    ERR_BAD_LENGTH    = 8'd11,
    ERR_CLASS_VC_BUSY = 8'd12
  } err_code_e;

  typedef enum logic [3:0] {
    HOFF_CHAIN   = 4'd1,
    HOFF_POSTED  = 4'd2,
    HOFF_UNEXP   = 4'd3,
    HOFF_AGE     = 4'd4
  } handoff_reason_e;

  typedef struct packed {
    evt_type_e   kind;
    logic [123:0] body;
  } evt_t;

  typedef struct packed {
    logic [8:0]                               rsvd;
    logic [2:0]                               count;
    logic [ACK_EVT_COOKIES-1:0][COOKIE_W-1:0] cookies;
  } evt_ack_t;

  typedef struct packed {
    logic [71:0]         rsvd;
    logic [GEN_W-1:0]    gen;
    logic [PKT_ID_W-1:0] pkt_id;
    logic [NID_W-1:0]    dst_nid;
    logic [COOKIE_W-1:0] cookie;
  } evt_timeout_t;

  // match, post rejected, cancel done and cancel miss; stamp only in match
  typedef struct packed {
    logic [43:0]              rsvd;
    logic [HANDLE_W-1:0]      stamp;
    logic [POST_COOKIE_W-1:0] cookie;
    logic [CTX_W-1:0]         ctx;
  } evt_ctx_t;

  typedef struct packed {
    logic [103:0]     rsvd;
    handoff_reason_e  reason;
    logic [CTX_W-1:0] ctx;
  } evt_handoff_t;

  typedef struct packed {
    logic [121:0]      rsvd;
    logic [PORT_W-1:0] port;
  } evt_port_t;

  typedef struct packed {
    logic [63:0]         rsvd;
    logic [31:0]         detail;
    logic [COOKIE_W-1:0] cookie;
    logic [3:0]          source;
    err_code_e           code;
  } evt_error_t;

  // matching records
  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [RANK_W-1:0]   rank;
    logic [TAG_W-1:0]    tag;
    logic [PORT_W-1:0]   port;
    logic [TICKET_W-1:0] ticket;
  } mreq_t;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [TICKET_W-1:0] ticket;
    match_status_e       status;
    logic [HANDLE_W-1:0] handle;
  } mres_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    match_status_e    status;
  } mdlv_t;

  // end-to-end records
  typedef struct packed {
    logic [FLOW_W-1:0]   flow;
    logic [CLASS_W-1:0]  cls;
    logic                ordered;
    logic [COOKIE_W-1:0] cookie;
    logic [NID_W-1:0]    dst_nid;
  } trk_rec_t;

  typedef struct packed {
    logic [NID_W-1:0]          dst_nid;
    logic [3:0]                count;
    ack_pair_t [ACK_PAIRS-1:0] pairs;
  } ack_rec_t;

  typedef struct packed {
    logic [NID_W-1:0]    src_nid;
    logic [PKT_ID_W-1:0] pkt_id;
    logic [GEN_W-1:0]    gen;
  } dlv_ack_t;

  // configuration from the register block
  typedef struct packed {
    logic                         enable;
    logic [NID_W-1:0]             local_nid;
    logic [3:0]                   weight_queue;
    logic [3:0]                   weight_credit;
    logic [3:0]                   weight_hint;
    logic [NUM_PORTS-1:0]         port_enable;
    logic [TIMER_W-1:0]           timeout;
    logic [TIMER_W-1:0]           quiet;
    logic [TIMER_W-1:0]           ack_timer;
    logic [15:0]                  evt_enable;
  } cfg_t;

  // per-port counter increments
  typedef struct packed {
    logic rx_pkt;
    logic rx_ack;
    logic crc_err;
    logic nid_err;
    logic overrun;
    logic framing;
    logic evt_lost;
  } ing_cnt_t;

  // per-context counters: one increment set per lane and cycle
  localparam int NUM_CTX_CNT = 9;
  localparam int CTX_IDX_W = $clog2(NUM_CTX);
  localparam int CNT_POST = 0;
  localparam int CNT_MSG = 1;
  localparam int CNT_MSG_MATCH = 2;
  localparam int CNT_POST_MATCH = 3;
  localparam int CNT_UNEXP = 4;
  localparam int CNT_NOT_MATCHED = 5;
  localparam int CNT_HANDOFF = 6;
  localparam int CNT_CANCEL = 7;
  localparam int CNT_REJECT = 8;

  typedef struct packed {
    logic [CTX_IDX_W-1:0]   ctx;
    logic [NUM_CTX_CNT-1:0] inc;
  } ctx_cnt_t;

  // context table read for the register window
  typedef struct packed {
    logic [1:0]       state;
    logic [SEQ_W-1:0] next_seq;
  } ctx_peek_t;

  typedef struct packed {
    logic tx_pkt;
    logic tx_ack;
    logic tx_ctrl;
    logic discard;
  } egr_cnt_t;

  // hashes
  function automatic logic [FLOW_W-1:0] flow_hash(input logic [NID_W-1:0] nid,
                                                  input logic [CLASS_W-1:0] cls);
    flow_hash = nid[11:0] ^ {4'b0, nid[19:12]} ^ {cls, 9'b0};
  endfunction

  function automatic logic stream_hash(input logic [NID_W-1:0] nid, input logic [CLASS_W-1:0] cls);
    stream_hash = ^{nid, cls};
  endfunction

  function automatic logic [BIN_W-1:0] fold_bin(input logic [79:0] key);
    logic [BIN_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < 80; i += BIN_W) begin
      acc ^= BIN_W'(key >> i);
    end
    fold_bin = acc;
  endfunction

  function automatic logic [BIN_W-1:0] bin_exact(input logic [CTX_W-1:0] ctx,
                                                 input logic [RANK_W-1:0] rank,
                                                 input logic [TAG_W-1:0] tag);
    bin_exact = fold_bin({8'h00, ctx, rank, tag});
  endfunction

  function automatic logic [BIN_W-1:0] bin_ctx_tag(input logic [CTX_W-1:0] ctx,
                                                   input logic [TAG_W-1:0] tag);
    bin_ctx_tag = fold_bin({8'h5a, 24'h0, ctx, tag});
  endfunction

  function automatic logic [BIN_W-1:0] bin_ctx_rank(input logic [CTX_W-1:0] ctx,
                                                    input logic [RANK_W-1:0] rank);
    bin_ctx_rank = fold_bin({8'ha5, 32'h0, ctx, rank});
  endfunction

  function automatic logic [BIN_W-1:0] bin_ctx(input logic [CTX_W-1:0] ctx);
    bin_ctx = fold_bin({8'h3c, 56'h0, ctx});
  endfunction

  // header CRC: CRC-32, polynomial 04C11DB7, initial value all ones,
  // bit 255 first, no reflection, no final inversion
  function automatic logic [CRC_W-1:0] hdr_crc_serial(input logic [HDR_FIELDS_W-1:0] fields);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = '1;
    for (int i = HDR_FIELDS_W - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ fields[i];
      crc = {crc[CRC_W-2:0], 1'b0} ^ ({CRC_W{feedback}} & 32'h04C1_1DB7);
    end
    hdr_crc_serial = crc;
  endfunction

  // The CRC is linear in the fields, so each bit is a constant XOR of the
  // fields under a mask. Masks are built at elaboration from the serial form;
  // the loop above alone synthesizes to a chain far deeper than one stage.
  function automatic logic [CRC_W-1:0][HDR_FIELDS_W-1:0] hdr_crc_masks();
    logic [CRC_W-1:0] zero;
    logic [CRC_W-1:0] one;
    zero = hdr_crc_serial('0);
    hdr_crc_masks = '0;
    for (int i = 0; i < HDR_FIELDS_W; i++) begin
      one = hdr_crc_serial(HDR_FIELDS_W'(1) << i) ^ zero;
      for (int j = 0; j < CRC_W; j++) begin
        hdr_crc_masks[j][i] = one[j];
      end
    end
  endfunction

  localparam logic [CRC_W-1:0] HDR_CRC_ZERO = hdr_crc_serial('0);
  localparam logic [CRC_W-1:0][HDR_FIELDS_W-1:0] HDR_CRC_MASK = hdr_crc_masks();

  function automatic logic [CRC_W-1:0] hdr_crc(input logic [HDR_FIELDS_W-1:0] fields);
    for (int j = 0; j < CRC_W; j++) begin
      hdr_crc[j] = HDR_CRC_ZERO[j] ^ (^(fields & HDR_CRC_MASK[j]));
    end
  endfunction

  // wrap-safe sequence order: a older than b
  function automatic logic seq_older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    seq_older = diff[SEQ_W-1];
  endfunction

  function automatic logic [6:0] payload_flits(input logic [LEN_W-1:0] len);
    payload_flits = 7'((len + LEN_W'(63)) >> 6);
  endfunction

endpackage
