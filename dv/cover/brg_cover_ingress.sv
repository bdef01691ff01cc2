module brg_cover_ingress (
    input logic i_clk,
    input logic i_rst_n,
    input logic imm_close,
    input logic over,
    input logic close_added,
    input logic link_fall,
    input logic restart,
    input logic close_wait
);

  // cause of a synthetic tail, and a close that waits for a free one
  covergroup cg_close with function sample (logic [2:0] cause);
    cp_cause: coverpoint cause {
      bins overrun = {3'd0};
      bins head = {3'd1};
      bins link_down = {3'd2};
      bins restart = {3'd3};
      bins wait_for_tail = {3'd4};
    }
  endgroup

  cg_close cover_close = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (imm_close) begin
        cover_close.sample(over ? 3'd0 : 3'd1);
      end
      if (close_added && link_fall) begin
        cover_close.sample(3'd2);
      end
      if (close_added && restart) begin
        cover_close.sample(3'd3);
      end
      if (close_wait) begin
        cover_close.sample(3'd4);
      end
    end
  end

endmodule

bind brg_ingress_pkt brg_cover_ingress u_cover_ingress (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .imm_close  (imm_close),
    .over       (over),
    .close_added((close_pending_nxt & ~close_pending_r) != '0),
    .link_fall  (s2_mark_r.fall),
    .restart    (restart_take),
    .close_wait (close_any && !close_ready)
);
