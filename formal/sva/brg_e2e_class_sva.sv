module brg_e2e_class_sva
  import brg_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_id_valid,
    input logic                  i_id_take,
    input trk_rec_t              i_id_rec,
    input logic                  o_flow_dec_valid,
    input logic    [CLASS_W-1:0] o_flow_dec_cls
);

  localparam int GHOST_W = PKT_ID_W + 3;

  // ghost: ordered IDs of each class taken and not yet decremented
  logic signed [GHOST_W-1:0] live_r[NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) live_r[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        live_r[c] <= live_r[c] +
            GHOST_W'(o_id_valid && i_id_take && i_id_rec.ordered && i_id_rec.cls == CLASS_W'(c)) -
            GHOST_W'(o_flow_dec_valid && o_flow_dec_cls == CLASS_W'(c));
      end
    end
  end

  // a decrement names a class with an ordered ID out, so its count never
  // goes below zero, and no class holds more ordered IDs than there are IDs
  a_dec_class_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flow_dec_valid |-> live_r[o_flow_dec_cls] > 0)
  else $error("brg_e2e_class_sva: decrement of class %0d with no ordered ID out", o_flow_dec_cls);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_class_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[c] >= 0 && live_r[c] <= GHOST_W'(NUM_PKT_IDS))
    else $error("brg_e2e_class_sva: class %0d has %0d ordered IDs out", c, live_r[c]);
  end

endmodule

bind brg_e2e_track brg_e2e_class_sva u_class_sva (.*);
