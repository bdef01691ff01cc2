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

  // link events on their way down the ingress pipeline
  typedef struct packed {
    logic fall;
    logic restart;
    logic rise;
  } rx_mark_t;

endpackage
