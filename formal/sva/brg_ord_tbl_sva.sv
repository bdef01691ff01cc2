module brg_ord_tbl_sva
  import brg_pkg::*;
#(
    parameter int NUM_FLOWS = brg_pkg::NUM_FLOWS,
    parameter int FLOW_W = $clog2(NUM_FLOWS)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              o_init_done,
    input logic              i_lk_valid,
    input logic [FLOW_W-1:0] i_lk_flow,
    input logic              o_lk_valid,
    input logic [PORT_W-1:0] o_lk_port,
    input logic              o_lk_busy,
    input logic              o_lk_frozen,
    input logic              i_upd_valid,
    input logic [FLOW_W-1:0] i_upd_flow,
    input logic [PORT_W-1:0] i_upd_port,
    input logic              i_upd_send,
    input logic              i_upd_freeze,
    input logic              i_dec_valid,
    input logic [FLOW_W-1:0] i_dec_flow,
    input logic              i_dec_timeout,
    input logic              i_resume_valid,
    input logic [FLOW_W-1:0] i_resume_flow,
    input logic              i_resume_repin
);

  localparam int COUNT_W = PKT_ID_W + 1;

  // ghost entries: sent and returned counts, newest port, frozen and kept
  logic [COUNT_W-1:0] sent_r     [NUM_FLOWS];
  logic [COUNT_W-1:0] ret_r      [NUM_FLOWS];
  logic [ PORT_W-1:0] pin_r      [NUM_FLOWS];
  logic               frozen_r   [NUM_FLOWS];
  logic               kept_r     [NUM_FLOWS];
  logic [ FLOW_W-1:0] lk1_flow_r;
  logic [ FLOW_W-1:0] lk2_flow_r;

  // the entry of the lookup result with the events of this cycle applied
  logic               send_l2;
  logic [COUNT_W-1:0] out_now;
  logic               frozen_now;
  logic               kept_now;
  logic [ PORT_W-1:0] pin_now;
  logic               busy_now;

  always_ff @(posedge i_clk) begin
    lk1_flow_r <= i_lk_flow;
    lk2_flow_r <= lk1_flow_r;
    if (!i_rst_n) begin
      for (int f = 0; f < NUM_FLOWS; f++) begin
        sent_r[f]   <= '0;
        ret_r[f]    <= '0;
        pin_r[f]    <= '0;
        frozen_r[f] <= 1'b0;
        kept_r[f]   <= 1'b0;
      end
    end else begin
      if (i_upd_valid && i_upd_send) begin
        sent_r[i_upd_flow] <= sent_r[i_upd_flow] + 1'b1;
        pin_r[i_upd_flow]  <= i_upd_port;
      end
      if (i_dec_valid) begin
        ret_r[i_dec_flow] <= ret_r[i_dec_flow] + 1'b1;
      end
      if (i_resume_valid) begin
        frozen_r[i_resume_flow] <= 1'b0;
        if (i_resume_repin) begin
          kept_r[i_resume_flow] <= 1'b0;
        end
      end
      if (i_upd_valid && i_upd_freeze) begin
        frozen_r[i_upd_flow] <= 1'b1;
      end
      if (i_dec_valid && i_dec_timeout) begin
        frozen_r[i_dec_flow] <= 1'b1;
        kept_r[i_dec_flow]   <= 1'b1;
      end
    end
  end

  always_comb begin
    send_l2 = i_upd_valid && i_upd_send && i_upd_flow == lk2_flow_r;
    out_now = sent_r[lk2_flow_r] - ret_r[lk2_flow_r] + COUNT_W'(send_l2)
        - COUNT_W'(i_dec_valid && i_dec_flow == lk2_flow_r);
    frozen_now = (i_upd_valid && i_upd_freeze && i_upd_flow == lk2_flow_r)
        || (i_dec_valid && i_dec_timeout && i_dec_flow == lk2_flow_r)
        || (frozen_r[lk2_flow_r] && !(i_resume_valid && i_resume_flow == lk2_flow_r));
    kept_now = (i_dec_valid && i_dec_timeout && i_dec_flow == lk2_flow_r)
        || (kept_r[lk2_flow_r]
        && !(i_resume_valid && i_resume_repin && i_resume_flow == lk2_flow_r));
    pin_now = send_l2 ? i_upd_port : pin_r[lk2_flow_r];
    busy_now = out_now != '0 || kept_now;
  end

  // a lookup answers two cycles after its request
  a_lk_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lk_valid |-> ##2 o_lk_valid)
  else $error("brg_ord_tbl_sva: lookup result not two cycles after its request");

  // a flow is free to move only at count zero and without a kept pin
  a_lk_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |-> o_lk_busy == busy_now)
  else $error("brg_ord_tbl_sva: flow %0d busy %0b, expected %0b", lk2_flow_r, o_lk_busy, busy_now);

  // a busy flow keeps the port of its newest send
  a_lk_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lk_valid && busy_now |-> o_lk_port == pin_now)
  else
    $error("brg_ord_tbl_sva: flow %0d pinned to %0d, expected %0d", lk2_flow_r, o_lk_port, pin_now);

  a_lk_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |-> o_lk_frozen == frozen_now)
  else
    $error(
        "brg_ord_tbl_sva: flow %0d frozen %0b, expected %0b", lk2_flow_r, o_lk_frozen, frozen_now
    );

endmodule

bind brg_ord_tbl brg_ord_tbl_sva #(
    .NUM_FLOWS(NUM_FLOWS),
    .FLOW_W   (FLOW_W)
) u_ord_tbl_sva (.*);
