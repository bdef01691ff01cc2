package brg_host_tx_pkg;

  import brg_pkg::*;

  // sizes
  localparam int SLOT_W = $clog2(HOSTTX_FLITS);
  localparam int FLITS_W = $clog2(MAX_PKT_FLITS + 1);
  localparam int RSP_RESERVE = MAX_PKT_FLITS;
  localparam int TAKE_CLASS_W = $clog2(HOSTTX_CLASS_RESERVE + 1);
  localparam int TAKE_POOL_W = FLITS_W;
  localparam int ORD_SEQ_W = $clog2(NUM_STREAMS * (HOSTTX_FLITS + 4));
  localparam int WORD_W = FLIT_W + SLOT_W;
  localparam int STREAM_W = $clog2(NUM_STREAMS);
  // a stream holds fewer than HOSTTX_FLITS packets, so one more bit orders them
  localparam int AGE_W = SLOT_W + 1;
  // flits a port holds back while both engines write it
  localparam int MERGE_DEPTH = 8;
  localparam int MERGE_COUNT_W = $clog2(MERGE_DEPTH + 2);

  // packet descriptor, one per queued packet
  typedef struct packed {
    logic [SLOT_W-1:0]       hdr;
    logic [FLITS_W-1:0]      flits;
    logic                    rsp;
    logic                    ordered;
    logic [ORD_SEQ_W-1:0]    seq;
    logic [AGE_W-1:0]        age;
    logic [FLOW_W-1:0] flow;
    logic [NID_W-1:0]        dst_nid;
    logic [COOKIE_W-1:0]     cookie;
    logic [TAKE_POOL_W-1:0]  take_pool;
    logic [TAKE_POOL_W-1:0]  take_shared;
  } desc_t;

  // accepted host beat
  typedef struct packed {
    logic [FLIT_W-1:0]    data;
    logic                 last;
    logic                 first;
    logic                 good;
    logic [FLITS_W-1:0]   flits;
    logic [ORD_SEQ_W-1:0] seq;
    cmd_t                 cmd;
  } beat_t;

  // dispatch pipeline entry
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic [CLASS_W-1:0]  cls;
    desc_t               desc;
  } cand_t;

  // Packet handed to an engine. With delay set the header is read a cycle
  // late. With behind set the header is read beside the other engine's last
  // flit on the port, and the port write merge puts it second.
  typedef struct packed {
    desc_t               desc;
    logic [CLASS_W-1:0]  cls;
    logic                drop;
    logic                delay;
    logic                behind;
    logic [PORT_W-1:0]   port;
    logic [PKT_ID_W-1:0] pkt_id;
    logic [GEN_W-1:0]    gen;
  } start_t;

  // one flit of space returned as its engine reads it, to shared space, the
  // response pool or the class reserve
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic               pool;
    logic               shared;
  } release_t;

endpackage
