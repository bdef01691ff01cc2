module brg_ingress_pkt
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int BUF_FLITS = brg_pkg::INGRESS_FLITS,
    parameter logic [PORT_W-1:0] PORT = '0,
    localparam int NUM_QUEUES = NUM_DATA_VCS * NUM_STREAMS + 1,
    localparam int QUEUE_W = $clog2(NUM_QUEUES)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // data and ack flits with their checks, stage 1
    input  logic                     i_s1_valid,
    input  side_t                    i_s1_side,
    input  logic      [  FLIT_W-1:0] i_s1_data,
    input  logic                     i_s1_crc_ok,
    input  logic                     i_s1_nid_ok,
    input  logic      [STREAM_W-1:0] i_s1_stream,
    input  logic                     i_s1_msg,
    input  rx_mark_t                 i_s1_mark,
    // link state and the credit check of the stage 2 flit
    input  logic                     i_init_wait,
    output logic      [    VC_W-1:0] o_s2_vc,
    output logic                     o_s2_pool,
    output logic                     o_s2_fall,
    output logic                     o_s2_rise,
    output logic                     o_restart_take,
    input  logic                     i_over,
    // buffer appends
    output logic                     o_wr,
    output logic      [ QUEUE_W-1:0] o_wr_queue,
    output rx_meta_t                 o_wr_meta,
    output logic      [  FLIT_W-1:0] o_wr_data,
    output logic                     o_drop_ret,
    output logic                     o_close_valid,
    output logic      [ QUEUE_W-1:0] o_close_queue,
    input  logic                     i_close_ready,
    output logic                     o_close_fire,
    output logic      [   DVC_W-1:0] o_close_vc,
    // error of the stage 2 flit and counter increments
    output logic                     o_flit_evt,
    output err_code_e                o_flit_code,
    output logic      [   NID_W-1:0] o_flit_src_nid,
    output ing_cnt_t                 o_cnt,
    // match requests for brg_mctl
    output logic                     o_mreq_valid,
    output mreq_t                    o_mreq,
    input  logic                     i_mreq_ready
);

  localparam int ACK_QUEUE = NUM_QUEUES - 1;
  localparam int MREQ_DEPTH = BUF_FLITS;

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_OPEN,
    PKT_DROP
  } pkt_state_e;

  // stage 2 register
  logic s2_valid_r;
  // control flits end at stage 1, so the ctrl bit is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  side_t s2_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FLIT_W-1:0] s2_data_r;
  logic s2_crc_ok_r;
  logic s2_nid_ok_r;
  logic [STREAM_W-1:0] s2_stream_r;
  logic s2_msg_r;
  rx_mark_t s2_mark_r;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t s2_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  // packet state per data VC
  pkt_state_e [NUM_DATA_VCS-1:0] pkt_state_r;
  pkt_state_e [NUM_DATA_VCS-1:0] pkt_state_nxt;
  logic [NUM_DATA_VCS-1:0][STREAM_W-1:0] open_stream_r;
  logic [NUM_DATA_VCS-1:0][STREAM_W-1:0] open_stream_nxt;
  logic [NUM_DATA_VCS-1:0] close_pending_r;
  logic [NUM_DATA_VCS-1:0] close_pending_nxt;

  // flit decision
  logic flit_live;
  logic is_ack;
  logic is_data;
  logic [DVC_W-1:0] dvc;
  logic over;
  logic restart_take;
  logic wr;
  logic [QUEUE_W-1:0] wr_queue;
  logic drop_ret;
  logic flit_evt;
  err_code_e flit_code;
  logic imm_close;
  logic head_after_close;
  ing_cnt_t cnt_nxt;
  rx_meta_t app_meta;

  // synthetic tails
  logic close_any;
  logic close_fire;
  logic close_ready;
  logic [DVC_W-1:0] close_vc;
  logic [QUEUE_W-1:0] close_queue;

  // match requests
  logic [TICKET_W-1:0] ticket_r;
  logic mreq_push;
  logic mreq_push_ready;
  // occupancy is not needed: the match request queue never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MREQ_DEPTH+1)-1:0] mreq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  mreq_t mreq_data;

  // stage 2 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_mark_r  <= '0;
    end else begin
      s2_valid_r <= i_s1_valid;
      s2_mark_r  <= i_s1_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_side_r <= i_s1_side;
    s2_data_r <= i_s1_data;
    s2_crc_ok_r <= i_s1_crc_ok;
    s2_nid_ok_r <= i_s1_nid_ok;
    s2_stream_r <= i_s1_stream;
    s2_msg_r <= i_s1_msg;
  end

  assign s2_hdr = hdr_t'(s2_data_r[HDR_FIELDS_W-1:0]);

  // credit check and phantom slots, from brg_ingress_link and brg_ingress_buf
  assign over = i_over;
  assign close_ready = i_close_ready;
  assign restart_take = s2_mark_r.restart && !i_init_wait;

  assign is_ack = (s2_side_r.vc == VC_ACK);
  assign is_data = (32'(s2_side_r.vc) < NUM_DATA_VCS);
  assign dvc = s2_side_r.vc[DVC_W-1:0];
  assign flit_live = s2_valid_r && !i_init_wait && (is_ack || is_data);

  // a head where a body was expected, or an overrun body, closes the open packet
  assign imm_close = flit_live && is_data && (pkt_state_r[dvc] == PKT_OPEN) &&
      !close_pending_r[dvc] && (over || s2_side_r.head);
  assign close_any = imm_close || (close_pending_r != '0);
  assign close_fire = close_any && close_ready;
  assign head_after_close = imm_close && close_fire && !over;

  always_comb begin
    close_vc = '0;
    if (imm_close) begin
      close_vc = dvc;
    end else begin
      for (int v = NUM_DATA_VCS - 1; v >= 0; v--) begin
        if (close_pending_r[v]) begin
          close_vc = DVC_W'(v);
        end
      end
    end
  end

  assign close_queue = QUEUE_W'(32'(close_vc) * NUM_STREAMS + 32'(open_stream_r[close_vc]));

  // flit decision
  always_comb begin
    pkt_state_nxt = pkt_state_r;
    open_stream_nxt = open_stream_r;
    close_pending_nxt = close_pending_r;
    wr = 1'b0;
    wr_queue = QUEUE_W'(ACK_QUEUE);
    drop_ret = 1'b0;
    flit_evt = 1'b0;
    flit_code = ERR_FRAMING;
    cnt_nxt = '0;
    mreq_push = 1'b0;

    if (close_fire) begin
      close_pending_nxt[close_vc] = 1'b0;
      cnt_nxt.framing = 1'b1;
    end

    if (s2_valid_r && !i_init_wait && !(is_ack || is_data)) begin
      flit_evt = 1'b1;
      flit_code = ERR_FRAMING;
      cnt_nxt.framing = 1'b1;
    end

    if (flit_live && is_ack) begin
      if (over) begin
        flit_evt = 1'b1;
        flit_code = ERR_OVERRUN;
        cnt_nxt.overrun = 1'b1;
      end else if (!(s2_side_r.head && s2_side_r.tail)) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_FRAMING;
        cnt_nxt.framing = 1'b1;
      end else if (!s2_crc_ok_r) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_HDR_CRC;
        cnt_nxt.crc_err = 1'b1;
      end else if (!s2_nid_ok_r) begin
        drop_ret = 1'b1;
        flit_evt = 1'b1;
        flit_code = ERR_DST_NID;
        cnt_nxt.nid_err = 1'b1;
      end else begin
        wr = 1'b1;
        cnt_nxt.rx_ack = 1'b1;
      end
    end

    if (flit_live && is_data) begin
      if (over) begin
        flit_evt = 1'b1;
        flit_code = ERR_OVERRUN;
        cnt_nxt.overrun = 1'b1;
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
      end else if (close_pending_r[dvc] || (imm_close && !head_after_close)) begin
        // the open packet is still waiting for its synthetic tail; a head lost
        // here is reported, its body flits are dropped quietly
        drop_ret = 1'b1;
        if (s2_side_r.head) begin
          flit_evt = 1'b1;
          flit_code = ERR_FRAMING;
          cnt_nxt.framing = 1'b1;
        end
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
      end else if (s2_side_r.head) begin
        if (!s2_crc_ok_r) begin
          drop_ret = 1'b1;
          flit_evt = 1'b1;
          flit_code = ERR_HDR_CRC;
          cnt_nxt.crc_err = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
        end else if (!s2_nid_ok_r) begin
          drop_ret = 1'b1;
          flit_evt = 1'b1;
          flit_code = ERR_DST_NID;
          cnt_nxt.nid_err = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_DROP;
        end else begin
          wr = 1'b1;
          wr_queue = QUEUE_W'(32'(dvc) * NUM_STREAMS + 32'(s2_stream_r));
          open_stream_nxt[dvc] = s2_stream_r;
          mreq_push = s2_msg_r;
          cnt_nxt.rx_pkt = 1'b1;
          pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE : PKT_OPEN;
        end
      end else begin
        case (pkt_state_r[dvc])
          PKT_OPEN: begin
            wr = 1'b1;
            wr_queue = QUEUE_W'(32'(dvc) * NUM_STREAMS + 32'(open_stream_r[dvc]));
          end
          PKT_DROP: begin
            drop_ret = 1'b1;
          end
          default: begin
            drop_ret = 1'b1;
            flit_evt = 1'b1;
            flit_code = ERR_FRAMING;
            cnt_nxt.framing = 1'b1;
          end
        endcase
        pkt_state_nxt[dvc] = s2_side_r.tail ? PKT_IDLE :
            ((pkt_state_r[dvc] == PKT_OPEN) ? PKT_OPEN : PKT_DROP);
      end
    end

    // an overrun or a head that found no free synthetic tail leaves the close pending
    if (imm_close && !(close_fire && (close_vc == dvc))) begin
      close_pending_nxt[dvc] = 1'b1;
    end

    // link down and a taken restart close what is open, INIT then waits for a head
    if (s2_mark_r.fall || s2_mark_r.rise || restart_take) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        if (s2_mark_r.fall || restart_take) begin
          if (pkt_state_nxt[v] == PKT_OPEN) begin
            close_pending_nxt[v] = 1'b1;
          end
        end
        pkt_state_nxt[v] = PKT_IDLE;
      end
    end
  end

  assign app_meta = '{
          head: s2_side_r.head,
          tail: s2_side_r.tail,
          err: 1'b0,
          msg: mreq_push,
          ticket: ticket_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_state_r <= {NUM_DATA_VCS{PKT_IDLE}};
      open_stream_r <= '0;
      close_pending_r <= '0;
    end else begin
      pkt_state_r <= pkt_state_nxt;
      open_stream_r <= open_stream_nxt;
      close_pending_r <= close_pending_nxt;
    end
  end

  // source NID of an error, from the layout of the flit's VC
  /* verilator lint_off UNUSEDSIGNAL */
  ack_t s2_ackf;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s2_ackf = ack_t'(s2_data_r[HDR_FIELDS_W-1:0]);

  assign o_s2_vc = s2_side_r.vc;
  assign o_s2_pool = s2_side_r.pool;
  assign o_s2_fall = s2_mark_r.fall;
  assign o_s2_rise = s2_mark_r.rise;
  assign o_restart_take = restart_take;
  assign o_wr = wr;
  assign o_wr_queue = wr_queue;
  assign o_wr_meta = app_meta;
  assign o_wr_data = s2_data_r;
  assign o_drop_ret = drop_ret;
  assign o_close_valid = close_any;
  assign o_close_queue = close_queue;
  assign o_close_fire = close_fire;
  assign o_close_vc = close_vc;
  assign o_flit_evt = flit_evt;
  assign o_flit_code = flit_code;
  assign o_flit_src_nid = is_ack ? s2_ackf.src_nid : s2_hdr.src_nid;
  assign o_cnt = cnt_nxt;

  // match requests
  assign mreq_data = '{
          ctx: s2_hdr.ctx,
          rank: s2_hdr.rank,
          tag: s2_hdr.tag,
          port: PORT,
          ticket: ticket_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticket_r <= '0;
    end else if (mreq_push) begin
      ticket_r <= ticket_r + 1'b1;
    end
  end

  brg_ingress_mreq #(
      .DEPTH(MREQ_DEPTH)
  ) u_mreq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(mreq_push),
      .o_push_ready(mreq_push_ready),
      .i_push_req  (mreq_data),
      .o_pop_valid (o_mreq_valid),
      .i_pop_ready (i_mreq_ready),
      .o_pop_req   (o_mreq),
      .o_count     (mreq_count)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mreq_push |-> mreq_push_ready)
  else $error("brg_ingress_pkt: match request queue full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_wait |-> pkt_state_r == {NUM_DATA_VCS{PKT_IDLE}})
  else $error("brg_ingress_pkt: packet open while INIT is pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr && s2_side_r.head |->
      pkt_state_r[dvc] != PKT_OPEN || head_after_close || is_ack)
  else $error("brg_ingress_pkt: head stored into an open packet");

endmodule
