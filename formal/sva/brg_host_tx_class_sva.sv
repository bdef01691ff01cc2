module brg_host_tx_class_sva
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input cand_t                                  s1_r,
    input cand_t                                  s2_r,
    input cand_t                                  s3_r,
    input logic                                   fail_r,
    input logic                                   fail_ord_r,
    input logic     [    CLASS_W-1:0]             fail_cls_r,
    input logic                                   o_id_take,
    input trk_rec_t                               o_id_rec,
    input logic                                   i_flow_dec_valid,
    input logic     [    CLASS_W-1:0]             i_flow_dec_cls,
    input logic     [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count_r
);

  localparam int GHOST_W = ORD_COUNT_W + 2;

  // ghost: ordered IDs taken and not yet freed, per class, signed so that a
  // decrement without a take shows
  logic signed [GHOST_W-1:0] live_r[NUM_CLASSES];
  logic signed [GHOST_W-1:0] expect_count[NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) live_r[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        live_r[c] <= live_r[c] +
            GHOST_W'(o_id_take && o_id_rec.ordered && o_id_rec.cls == CLASS_W'(c)) -
            GHOST_W'(i_flow_dec_valid && i_flow_dec_cls == CLASS_W'(c));
      end
    end
  end

  // the live ordered IDs, the ordered choices between select and decision,
  // and a failed ordered choice whose rewind is under way
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_count[c] = live_r[c] +
          GHOST_W'(s1_r.valid && s1_r.desc.ordered && s1_r.cls == CLASS_W'(c)) +
          GHOST_W'(s2_r.valid && s2_r.desc.ordered && s2_r.cls == CLASS_W'(c)) +
          GHOST_W'(s3_r.valid && s3_r.desc.ordered && s3_r.cls == CLASS_W'(c)) +
          GHOST_W'(fail_r && fail_ord_r && fail_cls_r == CLASS_W'(c));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_live_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[c] >= 0)
    else $error("brg_host_tx_class_sva: class %0d freed more ordered IDs than it took", c);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ord_count_r[c]) <= NUM_PKT_IDS)
    else $error("brg_host_tx_class_sva: ordered count of class %0d is %0d, past %0d", c,
                ord_count_r[c], NUM_PKT_IDS);

    a_count_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $signed({2'b00, ord_count_r[c]}) == expect_count[c])
    else $error("brg_host_tx_class_sva: ordered count of class %0d is %0d, live and selected %0d",
                c, ord_count_r[c], expect_count[c]);
  end

endmodule

bind brg_host_tx_dispatch brg_host_tx_class_sva u_class_sva (.*);
