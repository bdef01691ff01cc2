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

  // the entry as it stood after the events of the request cycle
  logic               busy_snap_r;
  logic               frozen_snap_r;
  logic [ PORT_W-1:0] pin_snap_r;

  always_ff @(posedge i_clk) begin
    lk1_flow_r <= i_lk_flow;
    busy_snap_r <= sent_r[lk1_flow_r] != ret_r[lk1_flow_r] || kept_r[lk1_flow_r];
    frozen_snap_r <= frozen_r[lk1_flow_r];
    pin_snap_r <= pin_r[lk1_flow_r];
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

  // a lookup answers two cycles after its request
  a_lk_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lk_valid |-> ##2 o_lk_valid)
  else $error("brg_ord_tbl_sva: lookup result not two cycles after its request");

  // a flow is free to move only at count zero and without a kept pin
  a_lk_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |-> o_lk_busy == busy_snap_r)
  else $error("brg_ord_tbl_sva: busy %0b, expected %0b", o_lk_busy, busy_snap_r);

  // a busy flow keeps the port of its newest send
  a_lk_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lk_valid && busy_snap_r |-> o_lk_port == pin_snap_r)
  else $error("brg_ord_tbl_sva: pinned to %0d, expected %0d", o_lk_port, pin_snap_r);

  a_lk_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |-> o_lk_frozen == frozen_snap_r)
  else $error("brg_ord_tbl_sva: frozen %0b, expected %0b", o_lk_frozen, frozen_snap_r);

endmodule

bind brg_ord_tbl brg_ord_tbl_sva #(
    .NUM_FLOWS(NUM_FLOWS),
    .FLOW_W   (FLOW_W)
) u_ord_tbl_sva (.*);
