module brg_cover_top
  import brg_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_cmd_tvalid,
    input logic                                  o_cmd_tready,
    input logic [                    RCMD_W-1:0] i_cmd_tdata,
    input logic                                  o_evt_tvalid,
    input logic                                  i_evt_tready,
    input logic [                     EVT_W-1:0] o_evt_tdata,
    input logic [               NUM_STREAMS-1:0] o_ej_tvalid,
    input logic [               NUM_STREAMS-1:0] i_ej_tready,
    input logic [  NUM_STREAMS-1:0][FLIT_W-1:0] o_ej_tdata,
    input logic [               NUM_STREAMS-1:0] o_ej_tlast,
    input logic [                 NUM_PORTS-1:0] o_tx_valid,
    input logic [                 NUM_PORTS-1:0] i_tx_ready,
    input logic [    NUM_PORTS-1:0][FLIT_W-1:0] o_tx_data,
    input side_t [                NUM_PORTS-1:0] o_tx_side
);

  evt_t         evt;
  evt_error_t   evt_error;
  evt_handoff_t evt_handoff;
  rcmd_t        rcmd;

  assign evt         = evt_t'(o_evt_tdata);
  assign evt_error   = evt_error_t'(evt.body);
  assign evt_handoff = evt_handoff_t'(evt.body);
  assign rcmd        = rcmd_t'(i_cmd_tdata);

  // events
  covergroup cg_event with function sample (evt_type_e kind);
    cp_kind: coverpoint kind {
      bins ack = {EVT_ACK};
      bins timeout = {EVT_TIMEOUT};
      bins match = {EVT_MATCH};
      bins handoff = {EVT_HANDOFF};
      bins handoff_done = {EVT_HANDOFF_DONE};
      bins disable_done = {EVT_DISABLE_DONE};
      bins resume_done = {EVT_RESUME_DONE};
      bins post_rejected = {EVT_POST_REJECTED};
      bins cancel_done = {EVT_CANCEL_DONE};
      bins cancel_miss = {EVT_CANCEL_MISS};
      bins port_down = {EVT_PORT_DOWN};
      bins port_up = {EVT_PORT_UP};
      bins error = {EVT_ERROR};
    }
  endgroup

  covergroup cg_error with function sample (err_code_e code);
    cp_code: coverpoint code {
      bins hdr_crc = {ERR_HDR_CRC};
      bins dst_nid = {ERR_DST_NID};
      bins overrun = {ERR_OVERRUN};
      bins framing = {ERR_FRAMING};
      bins len_mismatch = {ERR_LEN_MISMATCH};
      bins frozen_drop = {ERR_FROZEN_DROP};
      bins pin_down_drop = {ERR_PIN_DOWN_DROP};
      bins bad_opcode = {ERR_BAD_OPCODE};
      bins bad_command = {ERR_BAD_COMMAND};
      bins ctx_state = {ERR_CTX_STATE};
      bins bad_length = {ERR_BAD_LENGTH};
    }
  endgroup


  covergroup cg_handoff with function sample (handoff_reason_e reason);
    cp_reason: coverpoint reason {
      bins chain = {HOFF_CHAIN};
      bins posted = {HOFF_POSTED};
      bins unexp = {HOFF_UNEXP};
      bins age = {HOFF_AGE};
    }
  endgroup

  cg_event   cover_event = new;
  cg_error   cover_error = new;
  cg_handoff cover_handoff = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_evt_tvalid && i_evt_tready) begin
      cover_event.sample(evt.kind);
      if (evt.kind == EVT_ERROR) begin
        cover_error.sample(evt_error.code);
      end
      if (evt.kind == EVT_HANDOFF) begin
        cover_handoff.sample(evt_handoff.reason);
      end
    end
  end

  // posts and cancels by op, any_src and mask kind (zero, partial, all-ones field, any_tag)
  logic [1:0] mask_kind;

  assign mask_kind = rcmd.any_tag ? 2'd3 : rcmd.mask == '1 ? 2'd2 : rcmd.mask != '0 ? 2'd1 : 2'd0;

  covergroup cg_mask with function sample (logic [3:0] kind);
    cp_kind: coverpoint kind {bins kind[] = {[0 : 15]};}
  endgroup

  cg_mask cover_mask = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_cmd_tvalid && o_cmd_tready &&
        (rcmd.op == RCMD_POST || rcmd.op == RCMD_CANCEL)) begin
      cover_mask.sample({rcmd.op == RCMD_CANCEL, rcmd.any_src, mask_kind});
    end
  end

  // match status of every header beat
  logic       [NUM_STREAMS-1:0] in_packet_r;
  eject_hdr_t [NUM_STREAMS-1:0] ej_hdr;

  assign ej_hdr = o_ej_tdata;

  covergroup cg_status with function sample (match_status_e status);
    cp_status: coverpoint status {
      bins none = {MST_NONE};
      bins matched = {MST_MATCHED};
      bins unexpected = {MST_UNEXPECTED};
      bins handed_off = {MST_HANDED_OFF};
      bins not_matched = {MST_NOT_MATCHED};
    }
  endgroup

  cg_status cover_status = new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (o_ej_tvalid[s] && i_ej_tready[s]) begin
          if (!in_packet_r[s]) begin
            cover_status.sample(ej_hdr[s].status);
          end
          in_packet_r[s] <= !o_ej_tlast[s];
        end
      end
    end
  end

  // INIT sent alone and on the flit that carries an INIT_ACK
  covergroup cg_init with function sample (ctrl_t ctrl);
    cp_init: coverpoint {ctrl.init, ctrl.init_ack} {
      bins init_alone = {2'b10};
      bins init_with_ack = {2'b11};
    }
  endgroup

  cg_init cover_init = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_tx_valid[p] && i_tx_ready[p] && o_tx_side[p].ctrl) begin
          cover_init.sample(ctrl_t'(o_tx_data[p][HDR_FIELDS_W-1:0]));
        end
      end
    end
  end

endmodule

bind brg_top brg_cover_top u_cover_top (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cmd_tvalid(i_cmd_tvalid),
    .o_cmd_tready(o_cmd_tready),
    .i_cmd_tdata (i_cmd_tdata),
    .o_evt_tvalid(o_evt_tvalid),
    .i_evt_tready(i_evt_tready),
    .o_evt_tdata (o_evt_tdata),
    .o_ej_tvalid (o_ej_tvalid),
    .i_ej_tready (i_ej_tready),
    .o_ej_tdata  (o_ej_tdata),
    .o_ej_tlast  (o_ej_tlast),
    .o_tx_valid  (o_tx_valid),
    .i_tx_ready  (i_tx_ready),
    .o_tx_data   (o_tx_data),
    .o_tx_side   (o_tx_side)
);
