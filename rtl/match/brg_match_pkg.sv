package brg_match_pkg;

  import brg_pkg::*;

  // each matching module uses only some of the shared names
  /* verilator lint_off UNUSEDPARAM */

  // posted indexes, and the lists of an unexpected header
  localparam int NUM_INDEX = 4;
  localparam int NUM_LIST = 4;
  localparam int NUM_HASHED = 3;
  localparam int IDX_EXACT = 0;
  localparam int IDX_CTX_TAG = 1;
  localparam int IDX_CTX_RANK = 2;
  localparam int IDX_CTX = 3;
  localparam int LIST_AGE = 3;

  // error source of the receive command channel
  localparam logic [3:0] ERR_SOURCE_RCMD = 4'd15;

  typedef enum logic [1:0] {
    CTX_DISABLED = 2'd0,
    CTX_ACTIVE   = 2'd1,
    CTX_PURGING  = 2'd2,
    CTX_SOFTWARE = 2'd3
  } ctx_state_e;

  // why a context is PURGING, which also names the state it ends in
  typedef enum logic [1:0] {
    PURGE_DISABLE = 2'd0,
    PURGE_HANDOFF = 2'd1,
    PURGE_RESUME  = 2'd2
  } purge_kind_e;

  typedef enum logic [2:0] {
    OP_MSG     = 3'd0,
    OP_POST    = 3'd1,
    OP_ENABLE  = 3'd2,
    OP_DISABLE = 3'd3,
    OP_CANCEL  = 3'd4,
    OP_RESUME  = 3'd5,
    OP_BAD     = 3'd6
  } op_kind_e;

  /* verilator lint_on UNUSEDPARAM */

  // index of a post, which is also the unexpected list its walk follows
  function automatic logic [1:0] post_index(input logic any_src, input logic masked);
    return {masked, any_src};
  endfunction

  // an operation as taken from its queue
  typedef struct packed {
    op_kind_e                 kind;
    logic [2:0]               cmd_op;
    logic [1:0]               index;
    logic [CTX_W-1:0]         ctx;
    logic [RANK_W-1:0]        rank;
    logic [TAG_W-1:0]         tag;
    logic [TAG_W-1:0]         mask;
    logic [POST_COOKIE_W-1:0] cookie;
    logic [PORT_W-1:0]        port;
    logic [TICKET_W-1:0]      ticket;
  } op_t;

  // an issued operation with its context state and lock set; bins hold the
  // table row, so two keys that share a row also share a lock
  typedef struct packed {
    op_t                             op;
    logic                            in_range;
    ctx_state_e                      state;
    purge_kind_e                     purge;
    logic                            probe;
    logic [NUM_INDEX-1:0][BIN_W-1:0] bin;
    logic                            ctx_lock;
    logic [NUM_INDEX-1:0]            plock;
    logic [NUM_HASHED-1:0]           ulock;
  } issue_t;

  // an operation in flight holds the context or one of the bins
  // the check reads only the key and lock fields of the two records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic conflicts(input issue_t a, input issue_t b);
    logic c;
    c = a.ctx_lock && b.ctx_lock && (a.op.ctx == b.op.ctx);
    for (int i = 0; i < NUM_INDEX; i++) begin
      c = c || (a.plock[i] && b.plock[i] && (a.bin[i] == b.bin[i]));
    end
    for (int i = 0; i < NUM_HASHED; i++) begin
      c = c || (a.ulock[i] && b.ulock[i] && (a.bin[i] == b.bin[i]));
    end
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // event records
  function automatic evt_t ctx_event(input evt_type_e kind, input logic [CTX_W-1:0] ctx,
                                     input logic [POST_COOKIE_W-1:0] cookie,
                                     input logic [HANDLE_W-1:0] stamp);
    evt_ctx_t body;
    body = '0;
    body.ctx = ctx;
    body.cookie = cookie;
    body.stamp = stamp;
    return evt_t'{kind: kind, body: body};
  endfunction

  function automatic evt_t handoff_event(input logic [CTX_W-1:0] ctx,
                                         input handoff_reason_e reason);
    evt_handoff_t body;
    body = '0;
    body.ctx = ctx;
    body.reason = reason;
    return evt_t'{kind: EVT_HANDOFF, body: body};
  endfunction

  // an error reports the command and its context only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic evt_t error_event(input err_code_e code, input op_t op);
    evt_error_t body;
    body = '0;
    body.code = code;
    body.source = ERR_SOURCE_RCMD;
    body.detail = {13'b0, op.cmd_op, op.ctx};
    return evt_t'{kind: EVT_ERROR, body: body};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
