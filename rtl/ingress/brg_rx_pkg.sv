package brg_rx_pkg;

  localparam int DVC_W = $clog2(brg_pkg::NUM_DATA_VCS);
  localparam int STREAM_W = $clog2(brg_pkg::NUM_STREAMS);

  // data VC index on the ingress read interface, read by brg_eject only
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [DVC_W-1:0] DVC_REQ = DVC_W'(brg_pkg::VC_REQ);
  localparam logic [DVC_W-1:0] DVC_RSP = DVC_W'(brg_pkg::VC_RSP);
  /* verilator lint_on UNUSEDPARAM */

  // flit descriptor kept beside the ingress buffer; err marks the synthetic tail
  typedef struct packed {
    logic                         head;
    logic                         tail;
    logic                         err;
    logic                         msg;
    logic [brg_pkg::TICKET_W-1:0] ticket;
  } rx_meta_t;

  // ack flit fields kept in the ack record queue, with the pool of its credit
  typedef struct packed {
    logic                                        pool;
    logic [brg_pkg::NID_W-1:0]                   dst_nid;
    logic [brg_pkg::NID_W-1:0]                   src_nid;
    logic [3:0]                                  count;
    brg_pkg::ack_pair_t [brg_pkg::ACK_PAIRS-1:0] pairs;
  } rx_ack_t;

  // link events on their way down the ingress pipeline
  typedef struct packed {
    logic fall;
    logic restart;
    logic rise;
  } rx_mark_t;

endpackage
