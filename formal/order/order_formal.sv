module order_formal
  import brg_pkg::*;
#(
    localparam int NUM_FLOWS = 64,
    localparam int FLOW_W = $clog2(NUM_FLOWS),
    localparam int COUNT_W = PKT_ID_W + 1,
    localparam int NET_DEPTH = 2,
    localparam int TAG_W = 3
) (
    input logic              i_clk,
    // the tracked flow: any one entry, held for the run
    input logic [FLOW_W-1:0] i_flow_f,
    // lookup requests, other flows' decrements and resumes are free
    input logic              i_lk_req,
    input logic [FLOW_W-1:0] i_lk_flow,
    input logic              i_pick_port,
    input logic              i_room,
    input logic              i_pin_down,
    input logic              i_dec_valid,
    input logic [FLOW_W-1:0] i_dec_flow,
    input logic              i_dec_timeout,
    input logic              i_resume_valid,
    input logic [FLOW_W-1:0] i_resume_flow,
    input logic              i_resume_repin,
    // network of the tracked flow, per port
    input logic [       1:0] i_deliver,
    input logic [       1:0] i_lose
);

  logic [FLOW_W-1:0] flow_f;
  logic [FLOW_W-1:0] flow_f_r;

  logic              first_r = 1'b1;
  logic              rst_n;
  logic              init_done;
  logic              lk_valid;
  logic [PORT_W-1:0] lk_port;
  logic              lk_busy;
  logic              lk_frozen;
  logic              upd_valid;
  logic [FLOW_W-1:0] upd_flow;
  logic [PORT_W-1:0] upd_port;
  logic              upd_send;
  logic              upd_freeze;
  logic              dec_valid;
  logic              resume_valid;

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    flow_f_r <= i_flow_f;
  end

  assign flow_f = i_flow_f;

  always_comb begin
    if (!first_r) begin
      assume (i_flow_f == flow_f_r);
    end
  end

  assign rst_n = !first_r;

  order_dut u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .o_init_done   (init_done),
      .i_lk_valid    (i_lk_req && init_done),
      .i_lk_flow     (i_lk_flow),
      .o_lk_valid    (lk_valid),
      .o_lk_port     (lk_port),
      .o_lk_busy     (lk_busy),
      .o_lk_frozen   (lk_frozen),
      .i_upd_valid   (upd_valid),
      .i_upd_flow    (upd_flow),
      .i_upd_port    (upd_port),
      .i_upd_send    (upd_send),
      .i_upd_freeze  (upd_freeze),
      .i_dec_valid   (dec_valid),
      .i_dec_flow    (i_dec_flow),
      .i_dec_timeout (i_dec_timeout),
      .i_resume_valid(resume_valid),
      .i_resume_flow (i_resume_flow),
      .i_resume_repin(i_resume_repin)
  );

  // lookup pipeline of the dispatch model
  logic              lk1_valid_r;
  logic [FLOW_W-1:0] lk1_flow_r;
  logic              lk2_valid_r;
  logic [FLOW_W-1:0] lk2_flow_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      lk1_valid_r <= 1'b0;
      lk2_valid_r <= 1'b0;
    end else begin
      lk1_valid_r <= i_lk_req && init_done;
      lk2_valid_r <= lk1_valid_r;
    end
    lk1_flow_r <= i_lk_flow;
    lk2_flow_r <= lk1_flow_r;
  end

  // ghost state of the tracked flow
  logic [COUNT_W-1:0] sent_r;
  logic [COUNT_W-1:0] ret_r;
  logic [COUNT_W-1:0] out_r;
  logic [COUNT_W-1:0] dlv_r;
  logic [ PORT_W-1:0] pin_r;
  logic               frozen_r;
  logic               kept_r;
  logic [  TAG_W-1:0] next_tag_r;
  logic [        1:0] net_count_r [2];
  logic [  TAG_W-1:0] net_tag_r   [2] [NET_DEPTH];
  logic [COUNT_W-1:0] out_now;
  logic [COUNT_W-1:0] dlv_now;
  logic               frozen_now;
  logic               kept_now;
  logic [ PORT_W-1:0] pin_now;
  logic               send_f;
  logic               dec_f;
  logic               ack_f;
  logic               timeout_f;
  logic               freeze_f;
  logic               resume_f;
  logic               repin_f;
  logic [        1:0] pop;

  // the entry of the tracked flow as it stood after the events of the request cycle
  logic               busy_snap_r;
  logic               frozen_snap_r;
  logic [ PORT_W-1:0] pin_snap_r;

  // dispatch decision on the lookup result, presented as an update next cycle
  logic               go_send;
  logic               go_freeze;
  logic [ PORT_W-1:0] go_port;
  logic               result_is_f;
  logic               net_room;
  logic [ PORT_W-1:0] choice;

  // the result leaves out the updates of the two decisions before this one,
  // which the dispatch forwards
  logic               upd_valid_q;
  logic [FLOW_W-1:0]  upd_flow_q;
  logic [PORT_W-1:0]  upd_port_q;
  logic               upd_send_q;
  logic               upd_freeze_q;
  logic               fwd_1_send;
  logic               fwd_2_send;
  logic               view_busy;
  logic               view_frozen;
  logic [PORT_W-1:0]  view_port;

  assign fwd_1_send = upd_valid && upd_send && upd_flow == lk2_flow_r;
  assign fwd_2_send = upd_valid_q && upd_send_q && upd_flow_q == lk2_flow_r;
  assign view_busy = lk_busy || fwd_1_send || fwd_2_send;
  assign view_port = fwd_1_send ? upd_port : (fwd_2_send ? upd_port_q : lk_port);
  assign view_frozen = lk_frozen || (upd_valid && upd_freeze && upd_flow == lk2_flow_r)
      || (upd_valid_q && upd_freeze_q && upd_flow_q == lk2_flow_r);

  assign result_is_f = lk2_flow_r == flow_f;
  assign choice = view_busy ? view_port : PORT_W'(i_pick_port);

  // the port queue must have room for a packet of the tracked flow
  always_comb begin
    net_room = 1'b1;
    if (result_is_f) begin
      net_room = choice[PORT_W-1:1] == '0 && net_count_r[choice[0]] < 2'(NET_DEPTH)
          && !(upd_valid && upd_send && upd_flow == flow_f && upd_port == choice)
          && out_r < COUNT_W'(NUM_PKT_IDS - 1);
    end
  end

  always_comb begin
    go_send   = 1'b0;
    go_freeze = 1'b0;
    go_port   = choice;
    if (lk_valid && !view_frozen) begin
      if (view_busy && i_pin_down) begin
        go_freeze = 1'b1;
      end else begin
        go_send = i_room && net_room;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= go_send || go_freeze;
    end
    upd_flow   <= lk2_flow_r;
    upd_port   <= go_port;
    upd_send   <= go_send;
    upd_freeze <= go_freeze;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= upd_valid;
    end
    upd_flow_q   <= upd_flow;
    upd_port_q   <= upd_port;
    upd_send_q   <= upd_send;
    upd_freeze_q <= upd_freeze;
  end

  // acks only for delivered packets, timeouts for any outstanding one, and a
  // re-pin only once the network holds no packet of the tracked flow
  assign send_f    = upd_valid && upd_send && upd_flow == flow_f;
  assign freeze_f  = upd_valid && upd_freeze && upd_flow == flow_f;
  assign dec_f     = dec_valid && i_dec_flow == flow_f;
  assign ack_f     = dec_f && !i_dec_timeout;
  assign timeout_f = dec_f && i_dec_timeout;
  assign resume_f  = resume_valid && i_resume_flow == flow_f;
  assign repin_f   = resume_f && i_resume_repin;

  always_comb begin
    dec_valid = i_dec_valid && init_done;
    if (i_dec_valid && i_dec_flow == flow_f) begin
      dec_valid = init_done && out_r != '0 && (i_dec_timeout || dlv_r != '0);
    end
    resume_valid = i_resume_valid && init_done;
    if (i_resume_valid && i_resume_flow == flow_f && i_resume_repin) begin
      resume_valid = init_done && net_count_r[0] == '0 && net_count_r[1] == '0;
    end
  end

  // sent and returned counts kept apart, as in the table, so that the
  // induction invariant is an equality of counts
  assign out_r = sent_r - ret_r;
  assign out_now = out_r + COUNT_W'(send_f) - COUNT_W'(dec_f);
  assign frozen_now = freeze_f || timeout_f || (frozen_r && !resume_f);
  assign kept_now = timeout_f || (kept_r && !repin_f);
  assign pin_now = send_f ? upd_port : pin_r;

  // delivered and not yet acked, at most the outstanding count
  always_comb begin
    dlv_now = dlv_r - COUNT_W'(ack_f) + COUNT_W'(pop[0] && !i_lose[0]) + COUNT_W'(pop[1] && !i_lose[1]);
    if (dlv_now > out_now) begin
      dlv_now = out_now;
    end
  end

  assign pop[0] = (i_deliver[0] || i_lose[0]) && net_count_r[0] != '0;
  assign pop[1] = (i_deliver[1] || i_lose[1]) && net_count_r[1] != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sent_r      <= '0;
      ret_r       <= '0;
      dlv_r       <= '0;
      pin_r       <= '0;
      frozen_r    <= 1'b0;
      kept_r      <= 1'b0;
      next_tag_r  <= '0;
      net_count_r <= '{default: '0};
    end else begin
      sent_r   <= sent_r + COUNT_W'(send_f);
      ret_r    <= ret_r + COUNT_W'(dec_f);
      dlv_r    <= dlv_now;
      pin_r    <= pin_now;
      frozen_r <= frozen_now;
      kept_r   <= kept_now;
      if (send_f) begin
        next_tag_r <= next_tag_r + 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        logic push;
        push = send_f && upd_port == PORT_W'(p);
        if (pop[p]) begin
          net_tag_r[p][0] <= net_tag_r[p][1];
        end
        if (push) begin
          net_tag_r[p][net_count_r[p]-2'(pop[p])] <= next_tag_r;
        end
        net_count_r[p] <= net_count_r[p] + 2'(push) - 2'(pop[p]);
      end
    end
  end

  // ghost entry one cycle after the request, registered into the result cycle
  always_ff @(posedge i_clk) begin
    busy_snap_r   <= out_r != '0 || kept_r;
    frozen_snap_r <= frozen_r;
    pin_snap_r    <= pin_r;
  end

  // properties
  logic [TAG_W-1:0] age_head[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      age_head[p] = next_tag_r - net_tag_r[p][0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // delivery in injection order
      for (int p = 0; p < 2; p++) begin
        if (pop[p] && !i_lose[p]) begin
          for (int e = 0; e < NET_DEPTH; e++) begin
            if (2'(e) < net_count_r[1-p]) begin
              assert (next_tag_r - net_tag_r[1-p][e] < age_head[p]);
            end
          end
        end
      end

      // a new port only at count zero and without a kept pin
      if (send_f && upd_port != pin_r) begin
        assert (out_r == '0 && !kept_r);
      end

      // lookup results of the tracked flow
      if (lk_valid && result_is_f) begin
        assert (lk_busy == busy_snap_r);
        assert (lk_frozen == frozen_snap_r);
        assert (!lk_busy || lk_port == pin_snap_r);
      end
    end
  end

endmodule
