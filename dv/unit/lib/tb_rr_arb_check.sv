module tb_rr_arb_check #(
    parameter int N = 4,
    parameter int SEED_SALT = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_enable,
    input  int unsigned i_seed,
    output int          o_errors,
    output int          o_takes
);

  localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic take_wanted;
  logic take;
  logic [N-1:0] grant;
  logic [IDX_WIDTH-1:0] grant_idx;
  logic valid;

  brg_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_take     (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  assign take = take_wanted && valid;

  int unsigned state;
  int cycle;
  int pointer;
  logic started;

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  initial begin
    o_errors = 0;
    o_takes = 0;
    started = 1'b0;
    cycle = 0;
    pointer = 0;
    req = '0;
    take_wanted = 1'b0;
  end

  task automatic fail(input string what);
    o_errors++;
    $display("FAIL: %m cycle %0d: %s", cycle, what);
  endtask

  always @(posedge i_clk) begin
    int expected;
    if (!started && i_enable) begin
      state = i_seed * 32'hc2b2_ae35 + SEED_SALT;
      if (state == 0) state = 1;
      started = 1'b1;
    end

    if (!i_rst_n) begin
      pointer = 0;
    end else if (started) begin
      cycle++;

      // first requester at or after the pointer
      expected = -1;
      for (int k = 0; k < N; k++) begin
        if (expected < 0 && req[(pointer+k)%N]) expected = (pointer + k) % N;
      end
      if (valid !== (expected >= 0)) begin
        fail($sformatf("valid %0b, requests %b", valid, req));
      end
      if (expected >= 0) begin
        if (grant !== N'(1) << expected || int'(grant_idx) != expected) begin
          fail($sformatf(
               "grant %b index %0d, expected index %0d, requests %b pointer %0d",
               grant,
               grant_idx,
               expected,
               req,
               pointer
               ));
        end
        if (take) begin
          pointer = (expected + 1) % N;
          o_takes++;
        end
      end
    end

    if (started) begin
      req <= N'({next_random(), next_random()}) & N'({next_random(), next_random()});
      take_wanted <= (next_random() % 4) != 0;
    end
  end

endmodule
