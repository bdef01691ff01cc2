module brg_csr_ctx
  import brg_pkg::*;
#(
    parameter  int NUM_CTX     = brg_pkg::NUM_CTX,
    parameter  int NUM_STREAMS = brg_pkg::NUM_STREAMS,
    localparam int IDX_W       = $clog2(NUM_CTX),
    localparam int CNT_IDX_W   = $clog2(NUM_CTX_CNT)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_init_done,
    // increments
    input  logic                       i_ctx_cnt_valid,
    input  ctx_cnt_t                   i_ctx_cnt,
    input  logic     [NUM_STREAMS-1:0] i_mdlv_valid,
    input  mdlv_t    [NUM_STREAMS-1:0] i_mdlv,
    // clear of one context
    input  logic                       i_clear_valid,
    input  logic     [      IDX_W-1:0] i_clear_ctx,
    // software read
    input  logic                       i_rd_valid,
    input  logic     [      IDX_W-1:0] i_rd_ctx,
    input  logic     [  CNT_IDX_W-1:0] i_rd_cnt,
    output logic                       o_rd_done,
    output logic     [           31:0] o_rd_data
);

  // The matching lane never counts NOT_MATCHED, so its word holds the other
  // eight counters and each delivery stream keeps its own NOT_MATCHED count.
  localparam int MATCH_SLOTS = NUM_CTX_CNT - 1;

  function automatic int match_slot(input int cnt);
    match_slot = (cnt > CNT_NOT_MATCHED) ? cnt - 1 : cnt;
  endfunction

  // init sweep
  logic             sweep_valid_r;
  logic [IDX_W-1:0] sweep_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_valid_r <= 1'b1;
      sweep_ctx_r   <= '0;
    end else if (sweep_valid_r) begin
      sweep_ctx_r <= sweep_ctx_r + 1'b1;
      if (sweep_ctx_r == IDX_W'(NUM_CTX - 1)) begin
        sweep_valid_r <= 1'b0;
      end
    end
  end
  assign o_init_done = !sweep_valid_r;

  // lane increments
  logic [MATCH_SLOTS-1:0] match_inc;
  logic [NUM_STREAMS-1:0] dlv_inc;

  always_comb begin
    for (int c = 0; c < NUM_CTX_CNT; c++) begin
      if (c != CNT_NOT_MATCHED) begin
        match_inc[match_slot(c)] = i_ctx_cnt.inc[c];
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      dlv_inc[s] = i_mdlv_valid[s] && i_mdlv[s].status == MST_NOT_MATCHED &&
          i_mdlv[s].ctx < CTX_W'(NUM_CTX);
    end
  end

  logic [32*MATCH_SLOTS-1:0] match_rd;
  logic [NUM_STREAMS-1:0][31:0] dlv_rd;

  brg_csr_lane #(
      .NUM_CTX(NUM_CTX),
      .SLOTS  (MATCH_SLOTS)
  ) u_match_lane (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_valid_r),
      .i_sweep_ctx  (sweep_ctx_r),
      .i_inc_valid  (i_ctx_cnt_valid),
      .i_inc_ctx    (IDX_W'(i_ctx_cnt.ctx)),
      .i_inc        (match_inc),
      .i_clear_valid(i_clear_valid),
      .i_clear_ctx  (i_clear_ctx),
      .i_rd_valid   (i_rd_valid),
      .i_rd_ctx     (i_rd_ctx),
      .o_rd_data    (match_rd)
  );

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_dlv_lane
    brg_csr_lane #(
        .NUM_CTX(NUM_CTX),
        .SLOTS  (1)
    ) u_dlv_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_sweep_valid(sweep_valid_r),
        .i_sweep_ctx  (sweep_ctx_r),
        .i_inc_valid  (dlv_inc[s]),
        .i_inc_ctx    (IDX_W'(i_mdlv[s].ctx)),
        .i_inc        (1'b1),
        .i_clear_valid(i_clear_valid),
        .i_clear_ctx  (i_clear_ctx),
        .i_rd_valid   (i_rd_valid),
        .i_rd_ctx     (i_rd_ctx),
        .o_rd_data    (dlv_rd[s])
    );
  end

  // read: lane words, then the word or the NOT_MATCHED sum
  logic                         rd1_valid_r;
  logic [  CNT_IDX_W-1:0]       rd1_cnt_r;
  logic                         rd2_valid_r;
  logic                         rd2_sum_r;
  logic [           31:0]       rd2_word_r;
  logic [NUM_STREAMS-1:0][31:0] rd2_dlv_r;
  logic [           31:0]       dlv_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
    end else begin
      rd1_valid_r <= i_rd_valid;
      rd2_valid_r <= rd1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd1_cnt_r  <= i_rd_cnt;
    rd2_sum_r  <= (rd1_cnt_r == CNT_IDX_W'(CNT_NOT_MATCHED));
    rd2_dlv_r  <= dlv_rd;
    rd2_word_r <= '0;
    for (int c = 0; c < NUM_CTX_CNT; c++) begin
      if (c != CNT_NOT_MATCHED && rd1_cnt_r == CNT_IDX_W'(c)) begin
        rd2_word_r <= match_rd[32*match_slot(c)+:32];
      end
    end
  end

  always_comb begin
    dlv_sum = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      dlv_sum = dlv_sum + rd2_dlv_r[s];
    end
  end

  assign o_rd_done = rd2_valid_r;
  assign o_rd_data = rd2_sum_r ? dlv_sum : rd2_word_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_valid_r |->
                   !i_ctx_cnt_valid && !(|i_mdlv_valid) && !i_clear_valid && !i_rd_valid)
  else $error("brg_csr_ctx: increment, clear or read during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ctx_cnt_valid |-> !i_ctx_cnt.inc[CNT_NOT_MATCHED])
  else $error("brg_csr_ctx: NOT_MATCHED counted on the matching lane");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |->
                   i_rd_cnt < CNT_IDX_W'(NUM_CTX_CNT))
  else $error("brg_csr_ctx: counter index out of range");

endmodule
