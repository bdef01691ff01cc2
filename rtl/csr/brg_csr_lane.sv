module brg_csr_lane
  import brg_pkg::*;
#(
    parameter  int NUM_CTX = brg_pkg::NUM_CTX,
    parameter  int SLOTS   = 1,
    localparam int IDX_W   = $clog2(NUM_CTX),
    localparam int WORD_W  = 32 * SLOTS
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // init sweep
    input  logic              i_sweep_valid,
    input  logic [ IDX_W-1:0] i_sweep_ctx,
    // increments
    input  logic              i_inc_valid,
    input  logic [ IDX_W-1:0] i_inc_ctx,
    input  logic [ SLOTS-1:0] i_inc,
    // clear, ordered after the increment in stage two of this cycle
    input  logic              i_clear_valid,
    input  logic [ IDX_W-1:0] i_clear_ctx,
    // software read, data in the next cycle
    input  logic              i_rd_valid,
    input  logic [ IDX_W-1:0] i_rd_ctx,
    output logic [WORD_W-1:0] o_rd_data
);

  // stage one: registered increment, counter read
  logic               a_valid_r;
  logic [  IDX_W-1:0] a_ctx_r;
  logic [  SLOTS-1:0] a_inc_r;

  // stage two: add
  logic               b_valid_r;
  logic [  IDX_W-1:0] b_ctx_r;
  logic [  SLOTS-1:0] b_inc_r;
  logic               b_fwd_r;
  logic               b_fwd_last_r;
  logic [ WORD_W-1:0] b_ram;
  logic [ WORD_W-1:0] b_old;
  logic [ WORD_W-1:0] b_new;

  // stage three: write from registers
  logic               c_valid_r;
  logic [  IDX_W-1:0] c_ctx_r;
  logic [ WORD_W-1:0] c_word_r;

  // last write, forwarded to both reads
  logic [ WORD_W-1:0] last_r;

  // contexts cleared but not yet rewritten
  logic [NUM_CTX-1:0] stale_r;

  logic               wr_en;
  logic [  IDX_W-1:0] wr_ctx;
  logic [ WORD_W-1:0] wr_data;

  logic               rd_fwd_r;
  logic               rd_fwd_last_r;
  logic [  IDX_W-1:0] rd_ctx_r;
  logic [ WORD_W-1:0] rd_ram;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_inc_valid;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_ctx_r  <= i_inc_ctx;
    a_inc_r  <= i_inc;
    b_ctx_r  <= a_ctx_r;
    b_inc_r  <= a_inc_r;
    b_fwd_r  <= b_valid_r && (a_ctx_r == b_ctx_r);
    rd_fwd_r <= b_valid_r && (i_rd_ctx == b_ctx_r);
    rd_ctx_r <= i_rd_ctx;
  end

  // forwards of the write of stage three
  always_ff @(posedge i_clk) begin
    b_fwd_last_r  <= c_valid_r && (a_ctx_r == c_ctx_r);
    rd_fwd_last_r <= c_valid_r && (i_rd_ctx == c_ctx_r);
  end

  // counter copy for the read-modify-write
  brg_ram_2p #(
      .DEPTH(NUM_CTX),
      .WIDTH(WORD_W)
  ) u_count (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ctx),
      .i_wr_data(wr_data),
      .i_rd_en  (a_valid_r),
      .i_rd_addr(a_ctx_r),
      .o_rd_data(b_ram)
  );

  // The RAM read of stage one misses the sum of stage two, still in the
  // stage three register, and the write of stage three in the same cycle,
  // which is the last-write register one cycle later. A clear pending on the
  // context overrides both, because it was taken after them.
  always_comb begin
    if (stale_r[b_ctx_r]) begin
      b_old = '0;
    end else if (b_fwd_r) begin
      b_old = c_word_r;
    end else if (b_fwd_last_r) begin
      b_old = last_r;
    end else begin
      b_old = b_ram;
    end
    for (int s = 0; s < SLOTS; s++) begin
      b_new[32*s+:32] = b_old[32*s+:32] + 32'(b_inc_r[s]);
    end
  end

  // sum register
  always_ff @(posedge i_clk) begin
    c_ctx_r <= b_ctx_r;
    if (b_valid_r) begin
      c_word_r <= b_new;
    end
    if (c_valid_r) begin
      last_r <= c_word_r;
    end
  end

  // write port: sweep or stage three
  assign wr_en   = i_sweep_valid || c_valid_r;
  assign wr_ctx  = i_sweep_valid ? i_sweep_ctx : c_ctx_r;
  assign wr_data = i_sweep_valid ? '0 : c_word_r;

  // clear marks, set wins over the rewrite of the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_clear_valid && i_clear_ctx == IDX_W'(c)) begin
          stale_r[c] <= 1'b1;
        end else if (b_valid_r && b_ctx_r == IDX_W'(c)) begin
          stale_r[c] <= 1'b0;
        end
      end
    end
  end

  // read copy, written with the counter copy
  brg_ram_2p #(
      .DEPTH(NUM_CTX),
      .WIDTH(WORD_W)
  ) u_shadow (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ctx),
      .i_wr_data(wr_data),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_ctx),
      .o_rd_data(rd_ram)
  );

  always_comb begin
    if (stale_r[rd_ctx_r]) begin
      o_rd_data = '0;
    end else if (rd_fwd_r) begin
      o_rd_data = c_word_r;
    end else if (rd_fwd_last_r) begin
      o_rd_data = last_r;
    end else begin
      o_rd_data = rd_ram;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_sweep_valid && (b_valid_r || c_valid_r)))
  else $error("brg_csr_lane: increment during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inc_valid |=> ##2
                   wr_en && wr_ctx == $past(
      i_inc_ctx, 3
  ) && !i_sweep_valid)
  else $error("brg_csr_lane: increment not written three cycles after it arrived");

endmodule
