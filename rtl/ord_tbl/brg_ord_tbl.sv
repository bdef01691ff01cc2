module brg_ord_tbl
  import brg_pkg::*;
#(
    parameter int NUM_FLOWS = brg_pkg::NUM_FLOWS,
    parameter int FLOW_W = $clog2(NUM_FLOWS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_init_done,
    // dispatch side (brg_host_tx), see brg_host_tx
    input  logic              i_lk_valid,
    input  logic [FLOW_W-1:0] i_lk_flow,
    output logic              o_lk_valid,
    output logic [PORT_W-1:0] o_lk_port,
    output logic              o_lk_busy,
    output logic              o_lk_frozen,
    input  logic              i_upd_valid,
    input  logic [FLOW_W-1:0] i_upd_flow,
    input  logic [PORT_W-1:0] i_upd_port,
    input  logic              i_upd_send,
    input  logic              i_upd_freeze,
    // ack and timeout side (brg_e2e): one per cycle
    input  logic              i_dec_valid,
    input  logic [FLOW_W-1:0] i_dec_flow,
    input  logic              i_dec_timeout,   // also freeze and keep the pin
    // software resume (brg_mctl command channel)
    input  logic              i_resume_valid,
    input  logic [FLOW_W-1:0] i_resume_flow,
    input  logic              i_resume_repin   // also release the pin kept after a timeout
);

  // sent and returned counts wrap at 2^COUNT_W; their difference is exact
  // because no more than NUM_PKT_IDS packets are ever outstanding
  localparam int COUNT_W = PKT_ID_W + 1;

  // count words: LANES entries of consecutive flows share one RAM word
  localparam int LANES = 4;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORDS = NUM_FLOWS / LANES;
  localparam int WORD_W = FLOW_W - LANE_W;

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [COUNT_W-1:0] sent;
  } disp_t;

  typedef disp_t [LANES-1:0] disp_word_t;
  typedef logic [LANES-1:0][COUNT_W-1:0] ret_word_t;

  // init sweep
  logic                     init_busy_r;
  logic       [ FLOW_W-1:0] init_idx_r;

  // dispatch tables, one copy per reader
  logic                     disp_wr_en;
  logic       [ WORD_W-1:0] disp_wr_addr;
  disp_word_t               disp_wr_data;
  disp_word_t               disp_lk_rdata;
  disp_word_t               disp_upd_rdata;

  // returned count tables, one copy per reader
  logic                     ret_wr_en;
  logic       [ WORD_W-1:0] ret_wr_addr;
  ret_word_t                ret_wr_data;
  ret_word_t                ret_lk_rdata;
  ret_word_t                ret_dec_rdata;

  // frozen and kept flags, read for the lookup in L1
  logic                     flags_frozen;
  logic                     flags_kept;

  // events, registered at the ports
  logic                     upd_send_r;
  logic                     upd_freeze_r;
  logic       [ FLOW_W-1:0] upd_flow_r;
  logic       [ PORT_W-1:0] upd_port_r;
  logic                     dec_valid_r;
  logic       [ FLOW_W-1:0] dec_flow_r;
  logic                     dec_timeout_r;
  logic                     resume_valid_r;
  logic       [ FLOW_W-1:0] resume_flow_r;
  logic                     resume_repin_r;

  // update read-modify-write: U1 adds, U2 writes, and the last write
  logic                     u1_valid_r;
  logic       [ FLOW_W-1:0] u1_flow_r;
  logic       [ PORT_W-1:0] u1_port_r;
  disp_word_t               u1_base;
  disp_word_t               u1_new;
  logic                     u2_valid_r;
  logic       [ WORD_W-1:0] u2_word_r;
  disp_word_t               u2_data_r;
  logic                     uw_valid_r;
  logic       [ WORD_W-1:0] uw_word_r;
  disp_word_t               uw_data_r;

  // decrement read-modify-write: D1 adds, D2 writes, and the last write
  logic                     d1_valid_r;
  logic       [ FLOW_W-1:0] d1_flow_r;
  ret_word_t                d1_base;
  ret_word_t                d1_new;
  logic                     d2_valid_r;
  logic       [ WORD_W-1:0] d2_word_r;
  ret_word_t                d2_data_r;
  logic                     dw_valid_r;
  logic       [ WORD_W-1:0] dw_word_r;
  ret_word_t                dw_data_r;

  // lookup
  logic                     l1_valid_r;
  logic       [ FLOW_W-1:0] l1_flow_r;
  disp_word_t               l1_disp_word;
  ret_word_t                l1_ret_word;
  disp_t                    l1_base;
  logic       [COUNT_W-1:0] l1_ret;
  logic       [        1:0] l1_inc;
  logic       [        1:0] l1_dec;
  logic       [COUNT_W-1:0] l1_diff;
  logic       [ PORT_W-1:0] l1_port;
  logic                     l1_frozen;
  logic                     l1_kept;
  logic                     l1_busy;
  logic                     l2_valid_r;
  logic       [COUNT_W-1:0] l2_diff_r;
  logic       [ PORT_W-1:0] l2_port_r;
  logic                     l2_frozen_r;
  logic                     l2_busy_r;

  // events on one flow this cycle
  logic                     ev_freeze;
  logic                     ev_timeout;
  logic                     ev_resume;
  logic                     ev_repin;

  // events, registered at the ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_send_r     <= 1'b0;
      upd_freeze_r   <= 1'b0;
      dec_valid_r    <= 1'b0;
      resume_valid_r <= 1'b0;
    end else begin
      upd_send_r     <= i_upd_valid && i_upd_send;
      upd_freeze_r   <= i_upd_valid && i_upd_freeze;
      dec_valid_r    <= i_dec_valid;
      resume_valid_r <= i_resume_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_flow_r     <= i_upd_flow;
    upd_port_r     <= i_upd_port;
    dec_flow_r     <= i_dec_flow;
    dec_timeout_r  <= i_dec_timeout;
    resume_flow_r  <= i_resume_flow;
    resume_repin_r <= i_resume_repin;
  end

  // init sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_idx_r  <= '0;
    end else if (init_busy_r) begin
      init_idx_r <= init_idx_r + 1'b1;
      if (init_idx_r == FLOW_W'(NUM_FLOWS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // update stage 1: the writes of U2 and of the cycle before are not yet
  // visible in the RAM, newest first
  always_comb begin
    u1_base = disp_upd_rdata;
    if (uw_valid_r && uw_word_r == u1_flow_r[FLOW_W-1:LANE_W]) begin
      u1_base = uw_data_r;
    end
    if (u2_valid_r && u2_word_r == u1_flow_r[FLOW_W-1:LANE_W]) begin
      u1_base = u2_data_r;
    end
    u1_new = u1_base;
    u1_new[u1_flow_r[LANE_W-1:0]] = '{
        port: u1_port_r,
        sent: u1_base[u1_flow_r[LANE_W-1:0]].sent + 1'b1
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
      uw_valid_r <= 1'b0;
    end else begin
      u1_valid_r <= upd_send_r;
      u2_valid_r <= u1_valid_r;
      uw_valid_r <= u2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    u1_flow_r <= upd_flow_r;
    u1_port_r <= upd_port_r;
    u2_word_r <= u1_flow_r[FLOW_W-1:LANE_W];
    u2_data_r <= u1_new;
    uw_word_r <= u2_word_r;
    uw_data_r <= u2_data_r;
  end

  // update stage 2: the write ports take registers only
  assign disp_wr_en   = init_busy_r || u2_valid_r;
  assign disp_wr_addr = init_busy_r ? init_idx_r[FLOW_W-1:LANE_W] : u2_word_r;
  assign disp_wr_data = init_busy_r ? '0 : u2_data_r;

  brg_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH($bits(disp_word_t))
  ) u_disp_lk (
      .i_clk    (i_clk),
      .i_wr_en  (disp_wr_en),
      .i_wr_addr(disp_wr_addr),
      .i_wr_data(disp_wr_data),
      .i_rd_en  (i_lk_valid),
      .i_rd_addr(i_lk_flow[FLOW_W-1:LANE_W]),
      .o_rd_data(disp_lk_rdata)
  );

  // the update copy holds the ports as well, since a write carries the
  // whole word
  brg_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH($bits(disp_word_t))
  ) u_disp_upd (
      .i_clk    (i_clk),
      .i_wr_en  (disp_wr_en),
      .i_wr_addr(disp_wr_addr),
      .i_wr_data(disp_wr_data),
      .i_rd_en  (upd_send_r),
      .i_rd_addr(upd_flow_r[FLOW_W-1:LANE_W]),
      .o_rd_data(disp_upd_rdata)
  );

  // decrement stage 1
  always_comb begin
    d1_base = ret_dec_rdata;
    if (dw_valid_r && dw_word_r == d1_flow_r[FLOW_W-1:LANE_W]) begin
      d1_base = dw_data_r;
    end
    if (d2_valid_r && d2_word_r == d1_flow_r[FLOW_W-1:LANE_W]) begin
      d1_base = d2_data_r;
    end
    d1_new = d1_base;
    d1_new[d1_flow_r[LANE_W-1:0]] = d1_base[d1_flow_r[LANE_W-1:0]] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      dw_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= dec_valid_r;
      d2_valid_r <= d1_valid_r;
      dw_valid_r <= d2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_flow_r <= dec_flow_r;
    d2_word_r <= d1_flow_r[FLOW_W-1:LANE_W];
    d2_data_r <= d1_new;
    dw_word_r <= d2_word_r;
    dw_data_r <= d2_data_r;
  end

  // decrement stage 2
  assign ret_wr_en   = init_busy_r || d2_valid_r;
  assign ret_wr_addr = init_busy_r ? init_idx_r[FLOW_W-1:LANE_W] : d2_word_r;
  assign ret_wr_data = init_busy_r ? '0 : d2_data_r;

  brg_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH($bits(ret_word_t))
  ) u_ret_lk (
      .i_clk    (i_clk),
      .i_wr_en  (ret_wr_en),
      .i_wr_addr(ret_wr_addr),
      .i_wr_data(ret_wr_data),
      .i_rd_en  (i_lk_valid),
      .i_rd_addr(i_lk_flow[FLOW_W-1:LANE_W]),
      .o_rd_data(ret_lk_rdata)
  );

  brg_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH($bits(ret_word_t))
  ) u_ret_dec (
      .i_clk    (i_clk),
      .i_wr_en  (ret_wr_en),
      .i_wr_addr(ret_wr_addr),
      .i_wr_data(ret_wr_data),
      .i_rd_en  (dec_valid_r),
      .i_rd_addr(dec_flow_r[FLOW_W-1:LANE_W]),
      .o_rd_data(ret_dec_rdata)
  );

  // frozen and kept flags
  brg_ord_tbl_flags #(
      .NUM_FLOWS(NUM_FLOWS),
      .FLOW_W   (FLOW_W)
  ) u_flags (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init         (init_busy_r),
      .i_resume_valid (resume_valid_r),
      .i_resume_flow  (resume_flow_r),
      .i_resume_repin (resume_repin_r),
      .i_freeze_valid (upd_freeze_r),
      .i_freeze_flow  (upd_flow_r),
      .i_timeout_valid(dec_valid_r && dec_timeout_r),
      .i_timeout_flow (dec_flow_r),
      .i_lk_valid     (i_lk_valid),
      .i_lk_flow      (i_lk_flow),
      .o_lk_frozen    (flags_frozen),
      .o_lk_kept      (flags_kept)
  );

  // lookup stage 1: RAM data misses the writes of this and the previous
  // cycle and every registered update or decrement not yet in U2 or D2
  always_comb begin
    l1_disp_word = disp_lk_rdata;
    if (uw_valid_r && uw_word_r == l1_flow_r[FLOW_W-1:LANE_W]) begin
      l1_disp_word = uw_data_r;
    end
    if (u2_valid_r && u2_word_r == l1_flow_r[FLOW_W-1:LANE_W]) begin
      l1_disp_word = u2_data_r;
    end
    l1_ret_word = ret_lk_rdata;
    if (dw_valid_r && dw_word_r == l1_flow_r[FLOW_W-1:LANE_W]) begin
      l1_ret_word = dw_data_r;
    end
    if (d2_valid_r && d2_word_r == l1_flow_r[FLOW_W-1:LANE_W]) begin
      l1_ret_word = d2_data_r;
    end
  end

  assign l1_base = l1_disp_word[l1_flow_r[LANE_W-1:0]];
  assign l1_ret = l1_ret_word[l1_flow_r[LANE_W-1:0]];
  assign l1_inc = 2'(u1_valid_r && u1_flow_r == l1_flow_r)
      + 2'(upd_send_r && upd_flow_r == l1_flow_r);
  assign l1_dec = 2'(d1_valid_r && d1_flow_r == l1_flow_r)
      + 2'(dec_valid_r && dec_flow_r == l1_flow_r);
  assign l1_diff = l1_base.sent - l1_ret + COUNT_W'(l1_inc) - COUNT_W'(l1_dec);

  always_comb begin
    l1_port = l1_base.port;
    if (u1_valid_r && u1_flow_r == l1_flow_r) begin
      l1_port = u1_port_r;
    end
    if (upd_send_r && upd_flow_r == l1_flow_r) begin
      l1_port = upd_port_r;
    end
  end

  assign ev_freeze = (upd_freeze_r && upd_flow_r == l1_flow_r)
      || (dec_valid_r && dec_timeout_r && dec_flow_r == l1_flow_r);
  assign ev_timeout = dec_valid_r && dec_timeout_r && dec_flow_r == l1_flow_r;
  assign ev_resume = resume_valid_r && resume_flow_r == l1_flow_r;
  assign ev_repin = ev_resume && resume_repin_r;
  assign l1_frozen = ev_freeze || (flags_frozen && !ev_resume);
  assign l1_kept = ev_timeout || (flags_kept && !ev_repin);
  assign l1_busy = (l1_diff != '0) || l1_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= i_lk_valid;
      l2_valid_r <= l1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    l1_flow_r   <= i_lk_flow;
    l2_diff_r   <= l1_diff;
    l2_port_r   <= l1_port;
    l2_frozen_r <= l1_frozen;
    l2_busy_r   <= l1_busy;
  end

  // lookup stage 2
  // Events of the two cycles after the request are left out so that the result
  // comes from registers. brg_host_tx forwards its own updates of those cycles,
  // and a decrement, timeout or resume takes effect from the next lookups on.
  assign o_lk_valid  = l2_valid_r;
  assign o_lk_port   = l2_port_r;
  assign o_lk_busy   = l2_busy_r;
  assign o_lk_frozen = l2_frozen_r;

  // assertions
  if (WORDS * LANES != NUM_FLOWS) begin : g_size_check
    $error("brg_ord_tbl: NUM_FLOWS must be a multiple of %0d", LANES);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !i_lk_valid && !i_upd_valid && !i_dec_valid && !i_resume_valid)
  else $error("brg_ord_tbl: access during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> i_upd_send != i_upd_freeze)
  else $error("brg_ord_tbl: update is neither a send nor a freeze, or both");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lk_valid |-> 32'(l2_diff_r) <= NUM_PKT_IDS)
  else $error("brg_ord_tbl: outstanding count %0d out of range", l2_diff_r);

endmodule
