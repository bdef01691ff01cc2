module brg_rr_arb #(
    parameter  int N         = 4,
    localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_take,
    output logic [        N-1:0] o_grant,
    output logic [IDX_WIDTH-1:0] o_grant_idx,
    output logic                 o_valid
);

  // mask_r marks the indices at or above the priority pointer
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_unmasked;

  // lowest requester at or above the pointer, else the lowest overall
  assign req_masked = i_req & mask_r;
  assign grant_masked = req_masked & (~req_masked + 1'b1);
  assign grant_unmasked = i_req & (~i_req + 1'b1);
  assign o_grant = (req_masked != '0) ? grant_masked : grant_unmasked;
  assign o_valid = (i_req != '0);

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_WIDTH'(i);
      end
    end
  end

  // pointer moves past the granted index, wrapping to all ones after the top one
  always_comb begin
    mask_nxt = mask_r;
    if (i_take && o_valid) begin
      mask_nxt = ~(o_grant | (o_grant - 1'b1));
      if (mask_nxt == '0) begin
        mask_nxt = '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("brg_rr_arb: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("brg_rr_arb: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0))
  else $error("brg_rr_arb: valid does not match grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("brg_rr_arb: take without a grant");

endmodule
