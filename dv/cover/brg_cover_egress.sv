module brg_cover_egress
  import brg_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               link_ok,
    input logic               cr_ready_r,
    input logic [NUM_VCS-1:0] has_credit
);

  // a VC out of credit on a running link
  covergroup cg_credit_zero with function sample (int vc);
    cp_vc: coverpoint vc {
      bins request = {VC_REQ};
      bins response = {VC_RSP};
      bins ack = {VC_ACK};
    }
  endgroup

  cg_credit_zero cover_credit_zero = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && link_ok && cr_ready_r) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!has_credit[v]) begin
          cover_credit_zero.sample(v);
        end
      end
    end
  end

endmodule

bind brg_egress brg_cover_egress u_cover_egress (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .link_ok   (link_ok),
    .cr_ready_r(cr_ready_r),
    .has_credit(has_credit)
);
