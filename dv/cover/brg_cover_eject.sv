module brg_cover_eject (
    input logic i_clk,
    input logic i_rst_n,
    input logic pick_start,
    input logic pick_rsp,
    input logic req_ahead,
    input logic pick_done,
    input logic pick_other,
    input logic req_first
);

  // request pick, from a port past the pointer or wrapped to the lowest
  covergroup cg_req_pick with function sample (logic ahead);
    cp_pick: coverpoint ahead {bins ahead = {1'b1}; bins wrap = {1'b0};}
  endgroup

  // packet start, complete or ahead of its tail
  // A response ahead of its tail with flits of the other stream queued starts
  // by the reserve rule.
  covergroup cg_start with function sample (logic [2:0] kind);
    cp_kind: coverpoint kind {
      bins response_complete = {3'd0};
      bins response_other_empty = {3'd1};
      bins response_below_reserve = {3'd2};
      bins request_complete = {3'd4};
      bins request_other_empty = {3'd5};
    }
  endgroup

  // request wait bound reached, responses held back
  covergroup cg_req_wait with function sample (logic first);
    cp_first: coverpoint first {bins bound = {1'b1};}
  endgroup

  cg_req_pick cover_req_pick = new;
  cg_start cover_start = new;
  cg_req_wait cover_req_wait = new;

  logic [2:0] start_kind;

  assign start_kind = {!pick_rsp, 2'(pick_done ? 0 : pick_other ? 2 : 1)};

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (pick_start) begin
        cover_start.sample(start_kind);
        if (!pick_rsp) begin
          cover_req_pick.sample(req_ahead);
        end
      end
      if (req_first) begin
        cover_req_wait.sample(req_first);
      end
    end
  end

endmodule

bind brg_eject_engine brg_cover_eject u_cover_eject (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .pick_start        (pick_start),
    .pick_rsp          (pick_rsp),
    .req_ahead         ((req_req & req_mask_r) != '0),
    .pick_done         (i_q_done[pick_port][pick_vc]),
    .pick_other        (i_q_other[pick_port][pick_vc]),
    .req_first         (req_first_r)
);
