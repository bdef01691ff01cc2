module brg_ingress_parse
  import brg_pkg::*;
  import brg_rx_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_run,
    // link state of this cycle, and the registered copy of brg_csr
    input  logic                    i_link_now,
    input  logic                    i_link_up,
    input  logic     [   NID_W-1:0] i_local_nid,
    // peer restart from the own egress, and INIT pending when its INIT was at stage 1
    input  logic                    i_peer_restart,
    input  logic                    i_init_seen,
    // link
    input  logic                    i_rx_valid,
    input  logic     [  FLIT_W-1:0] i_rx_data,
    input  side_t                   i_rx_side,
    output logic                    o_link_on,
    // control flits, stage 1
    output logic                    o_rx_ctrl_valid,
    output ctrl_t                   o_rx_ctrl,
    // data and ack flits with their checks, stage 1
    output logic                    o_s1_valid,
    output side_t                   o_s1_side,
    output logic     [  FLIT_W-1:0] o_s1_data,
    output logic                    o_s1_crc_ok,
    output logic                    o_s1_nid_ok,
    output logic     [STREAM_W-1:0] o_s1_stream,
    output logic                    o_s1_msg,
    output rx_mark_t                o_s1_mark
);

  // input register
  logic link_up_r;
  logic link_on;
  rx_mark_t mark0;
  logic s1_valid_r;
  side_t s1_side_r;
  logic [FLIT_W-1:0] s1_data_r;
  rx_mark_t s1_mark_r;

  // header checks, on field views of the flit
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t s1_hdr;
  ack_t s1_ackf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s1_crc_ok;
  logic s1_nid_ok;

  // input register
  assign link_on = i_run && i_link_up;
  assign mark0.fall = link_up_r && !link_on;
  assign mark0.rise = link_on && !link_up_r;
  // a restart whose INIT reached stage 1 while INIT was pending is not
  // answered, even when the same flit carried the matching INIT_ACK
  assign mark0.restart = link_on && i_peer_restart && !i_init_seen;

  // The live state drops the flit of the cycle in which the link falls, which
  // the registered state would still take. Only the valid is gated.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r  <= 1'b0;
      s1_valid_r <= 1'b0;
      s1_mark_r  <= '0;
    end else begin
      link_up_r  <= link_on;
      s1_valid_r <= i_rx_valid && link_on && i_link_now;
      s1_mark_r  <= mark0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_side_r <= i_rx_side;
    s1_data_r <= i_rx_data;
  end

  // control flits go straight to the own egress
  assign o_rx_ctrl_valid = s1_valid_r && s1_side_r.ctrl;
  assign o_rx_ctrl = ctrl_t'(s1_data_r[$bits(ctrl_t)-1:0]);

  // header checks
  assign s1_hdr = hdr_t'(s1_data_r[HDR_FIELDS_W-1:0]);
  assign s1_ackf = ack_t'(s1_data_r[HDR_FIELDS_W-1:0]);
  assign s1_crc_ok = (hdr_crc(s1_data_r[HDR_FIELDS_W-1:0]) == s1_data_r[CRC_LSB+:CRC_W]);
  assign s1_nid_ok = (s1_side_r.vc == VC_ACK) ? (s1_ackf.dst_nid == i_local_nid) :
      (s1_hdr.dst_nid == i_local_nid);

  assign o_link_on = link_on;
  assign o_s1_valid = s1_valid_r && !s1_side_r.ctrl;
  assign o_s1_side = s1_side_r;
  assign o_s1_data = s1_data_r;
  assign o_s1_crc_ok = s1_crc_ok;
  assign o_s1_nid_ok = s1_nid_ok;
  assign o_s1_stream = STREAM_W'(stream_hash(s1_hdr.src_nid, s1_hdr.cls));
  assign o_s1_msg = (s1_side_r.vc == VC_REQ) && (s1_hdr.opcode == OPC_MSG);
  assign o_s1_mark = s1_mark_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ctrl_valid |-> link_up_r)
  else $error("brg_ingress_parse: control flit passed while the link is down");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_now |=> !s1_valid_r)
  else $error("brg_ingress_parse: flit taken in a cycle in which the link was down");

endmodule
