module brg_mctl_issue
  import brg_pkg::*;
  import brg_match_pkg::*;
#(
    parameter  int NUM_PORTS  = brg_pkg::NUM_PORTS,
    parameter  int NUM_CTX    = brg_pkg::NUM_CTX,
    parameter  int MATCH_BINS = brg_pkg::MATCH_BINS,
    localparam int BIN_IDX_W  = (MATCH_BINS > 1) ? $clog2(MATCH_BINS) : 1,
    localparam int CTX_IDX_W  = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    // decision slot of the frame, with room for the events
    input  logic                        i_slot,
    // queue heads
    input  logic        [NUM_PORTS-1:0] i_mreq_valid,
    input  mreq_t       [NUM_PORTS-1:0] i_mreq,
    output logic        [NUM_PORTS-1:0] o_mreq_ready,
    input  logic                        i_cmd_tvalid,
    output logic                        o_cmd_tready,
    input  logic        [   RCMD_W-1:0] i_cmd_tdata,
    // context state
    input  ctx_state_e  [  NUM_CTX-1:0] i_state,
    input  purge_kind_e [  NUM_CTX-1:0] i_kind,
    // operation in stage 1, which holds its locks until it has written
    input  logic                        i_held_valid,
    input  issue_t                      i_held,
    // bins held or about to be taken by the purge, and those it has waited on
    input  logic                        i_purge_valid,
    input  issue_t                      i_purge,
    input  logic                        i_block_valid,
    input  issue_t                      i_block,
    input  logic                        i_block_posts,
    // stage 1 operation dropped by a late lock
    input  logic                        i_abort,
    input  op_t                         i_abort_op,
    // issued operation
    output logic                        o_issue_fire,
    output issue_t                      o_issue,
    output logic                        o_restart_valid,
    output logic        [CTX_IDX_W-1:0] o_restart_ctx,
    // flow resume
    output logic                        o_flow_resume_valid,
    output logic        [   FLOW_W-1:0] o_flow_resume_flow,
    output logic                        o_flow_resume_repin
);

  localparam int NUM_CAND = NUM_PORTS + 1;
  localparam int CMD_CAND = NUM_PORTS;
  localparam int CAND_IDX_W = (NUM_CAND > 1) ? $clog2(NUM_CAND) : 1;

  // context state and lock set of an operation
  function automatic issue_t decode(input op_t op, input ctx_state_e [NUM_CTX-1:0] states,
                                    input purge_kind_e [NUM_CTX-1:0] kinds);
    issue_t d;
    logic [CTX_IDX_W-1:0] idx;
    d.op = op;
    idx = CTX_IDX_W'(op.ctx);
    d.in_range = (32'(op.ctx) < NUM_CTX);
    d.state = d.in_range ? states[idx] : CTX_DISABLED;
    d.purge = d.in_range ? kinds[idx] : PURGE_DISABLE;
    d.probe = d.in_range && (d.state == CTX_ACTIVE) &&
        ((op.kind == OP_MSG) || (op.kind == OP_POST) || (op.kind == OP_CANCEL));
    d.bin[IDX_EXACT] = BIN_W'(BIN_IDX_W'(bin_exact(op.ctx, op.rank, op.tag)));
    d.bin[IDX_CTX_TAG] = BIN_W'(BIN_IDX_W'(bin_ctx_tag(op.ctx, op.tag)));
    d.bin[IDX_CTX_RANK] = BIN_W'(BIN_IDX_W'(bin_ctx_rank(op.ctx, op.rank)));
    d.bin[IDX_CTX] = BIN_W'(BIN_IDX_W'(bin_ctx(op.ctx)));
    d.ctx_lock = d.in_range;
    d.plock = '0;
    d.ulock = '0;
    if (d.probe && (op.kind == OP_CANCEL)) begin
      d.plock = NUM_INDEX'(1) << op.index;
    end
    if (d.probe && (op.kind == OP_MSG)) begin
      d.plock = '1;
      d.ulock = '1;
    end
    if (d.probe && (op.kind == OP_POST)) begin
      // the age list of a post with both wildcards is covered by the context lock
      d.plock = NUM_INDEX'(1) << op.index;
      d.ulock = NUM_HASHED'((NUM_INDEX)'(1) << op.index);
    end
    return d;
  endfunction

  // queue heads
  op_t [NUM_CAND-1:0] cand_op;
  logic [NUM_CAND-1:0] cand_valid;
  issue_t [NUM_CAND-1:0] cand;
  logic [NUM_CAND-1:0] cand_req;
  logic [NUM_CAND-1:0] cand_grant;
  logic [CAND_IDX_W-1:0] cand_grant_idx;
  logic cand_any;
  // reserved command bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  rcmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd = rcmd_t'(i_cmd_tdata);

  // effective mask, all ones for ANY_TAG, only for posts and cancels
  logic [TAG_W-1:0] cmd_mask;

  always_comb begin
    cmd_mask = '0;
    if ((cmd.op == RCMD_POST) || (cmd.op == RCMD_CANCEL)) begin
      cmd_mask = cmd.any_tag ? '1 : cmd.mask;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cand_op[p] = '0;
      cand_op[p].kind = OP_MSG;
      cand_op[p].ctx = i_mreq[p].ctx;
      cand_op[p].rank = i_mreq[p].rank;
      cand_op[p].tag = i_mreq[p].tag;
      cand_op[p].port = i_mreq[p].port;
      cand_op[p].ticket = i_mreq[p].ticket;
      cand_valid[p] = i_mreq_valid[p];
    end
    cand_op[CMD_CAND] = '0;
    cand_op[CMD_CAND].cmd_op = cmd.op;
    cand_op[CMD_CAND].ctx = cmd.ctx;
    cand_op[CMD_CAND].rank = cmd.rank;
    cand_op[CMD_CAND].tag = cmd.tag;
    cand_op[CMD_CAND].mask = cmd_mask;
    cand_op[CMD_CAND].cookie = cmd.cookie;
    cand_op[CMD_CAND].index = post_index(cmd.any_src, cmd_mask != '0);
    unique case (cmd.op)
      RCMD_POST: cand_op[CMD_CAND].kind = OP_POST;
      RCMD_CANCEL: cand_op[CMD_CAND].kind = OP_CANCEL;
      RCMD_CTX_ENABLE: cand_op[CMD_CAND].kind = OP_ENABLE;
      RCMD_CTX_DISABLE: cand_op[CMD_CAND].kind = OP_DISABLE;
      RCMD_RESUME_CTX: cand_op[CMD_CAND].kind = OP_RESUME;
      default: cand_op[CMD_CAND].kind = OP_BAD;
    endcase
    cand_valid[CMD_CAND] = i_cmd_tvalid && (cmd.op != RCMD_RESUME_FLOW);
  end

  // a head that meets a lock of the held operation waits, others may pass it
  // The heads are decoded and checked in slot 3 for the decision in slot 0. In
  // between a waiting head is unchanged, the held operation stays in stage 1,
  // context state changes only in slots 1 and 2, and the purge shows a lock
  // before it takes it.
  logic [NUM_CAND-1:0] cand_block;

  for (genvar q = 0; q < NUM_CAND; q++) begin : g_cand
    assign cand[q] = decode(cand_op[q], i_state, i_kind);
    assign cand_block[q] = i_block_valid && (conflicts(
        cand[q], i_block
    ) || (i_block_posts && cand[q].probe && (cand[q].op.kind == OP_POST)));
    assign cand_req[q] = cand_valid[q] && !(i_held_valid && conflicts(
        cand[q], i_held
    )) && !(i_purge_valid && conflicts(
        cand[q], i_purge
    )) && !cand_block[q];
  end

  issue_t [NUM_CAND-1:0] cand_r;
  logic   [NUM_CAND-1:0] cand_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_req_r <= '0;
    end else begin
      cand_req_r <= cand_req;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r <= cand;
  end

  // restart register
  // An operation dropped by a late lock goes first at the next decision, before any
  // other operation of its context can be taken.
  logic restart_valid_r;
  op_t restart_r;
  issue_t restart_issue;
  issue_t restart_issue_r;
  logic restart_ok;
  logic restart_ok_r;
  logic issue_restart;
  logic issue_queue;

  assign restart_issue = decode(restart_r, i_state, i_kind);
  assign restart_ok = restart_valid_r && !(i_purge_valid && conflicts(
      restart_issue, i_purge
  )) && !(i_block_valid && (conflicts(
      restart_issue, i_block
  ) || (i_block_posts && restart_issue.probe && (restart_issue.op.kind == OP_POST))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_ok_r <= 1'b0;
    end else begin
      restart_ok_r <= restart_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    restart_issue_r <= restart_issue;
  end

  assign issue_restart = i_slot && restart_valid_r && restart_ok_r;
  assign issue_queue   = i_slot && !restart_valid_r && cand_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_valid_r <= 1'b0;
    end else if (i_abort) begin
      restart_valid_r <= 1'b1;
    end else if (issue_restart) begin
      restart_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_abort) begin
      restart_r <= i_abort_op;
    end
  end

  brg_rr_arb #(
      .N(NUM_CAND)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (cand_req_r),
      .i_take     (issue_queue),
      .o_grant    (cand_grant),
      .o_grant_idx(cand_grant_idx),
      .o_valid    (cand_any)
  );

  assign o_issue_fire = issue_restart || issue_queue;
  assign o_issue = issue_restart ? restart_issue_r : cand_r[cand_grant_idx];
  assign o_restart_valid = restart_valid_r;
  assign o_restart_ctx = CTX_IDX_W'(restart_r.ctx);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_mreq_ready[p] = issue_queue && cand_grant[p];
    end
  end

  // flow resume is taken at once, it has no context to order against
  logic flow_take;

  assign flow_take = i_run && i_cmd_tvalid && (cmd.op == RCMD_RESUME_FLOW);
  assign o_cmd_tready = flow_take || (issue_queue && cand_grant[CMD_CAND]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flow_resume_valid <= 1'b0;
    end else begin
      o_flow_resume_valid <= flow_take;
    end
  end

  always_ff @(posedge i_clk) begin
    o_flow_resume_flow  <= flow_hash(cmd.rank[NID_W-1:0], cmd.tag[CLASS_W-1:0]);
    o_flow_resume_repin <= cmd.repin;
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !restart_valid_r)
  else $error("brg_mctl_issue: second operation dropped while one waits to restart");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_slot |-> !o_issue_fire)
  else $error("brg_mctl_issue: issue outside the decision slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_run |-> o_mreq_ready == '0 && !o_cmd_tready)
  else $error("brg_mctl_issue: request taken while not running");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_fire && !issue_restart |-> cand_valid[cand_grant_idx])
  else $error("brg_mctl_issue: issue without a queue head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_fire && !issue_restart |-> cand_op[cand_grant_idx] == o_issue.op &&
      cand[cand_grant_idx] == o_issue)
  else $error("brg_mctl_issue: queue head changed after its decode");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_restart |-> restart_issue == restart_issue_r)
  else $error("brg_mctl_issue: restarted operation changed after its decode");

endmodule
