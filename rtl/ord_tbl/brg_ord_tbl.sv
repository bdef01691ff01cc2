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
  localparam int DISP_W = PORT_W + COUNT_W;

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [COUNT_W-1:0] sent;
  } disp_t;

  // init sweep
  logic                init_busy_r;
  logic  [ FLOW_W-1:0] init_idx_r;

  // dispatch tables, one copy per reader
  logic                disp_wr_en;
  logic  [ FLOW_W-1:0] disp_wr_addr;
  disp_t               disp_wr_data;
  disp_t               disp_lk_rdata;
  logic  [COUNT_W-1:0] sent_upd_rdata;

  // returned count tables, one copy per reader
  logic                ret_wr_en;
  logic  [ FLOW_W-1:0] ret_wr_addr;
  logic  [COUNT_W-1:0] ret_wr_data;
  logic  [COUNT_W-1:0] ret_lk_rdata;
  logic  [COUNT_W-1:0] ret_dec_rdata;

  // frozen and kept flags, read for the lookup in L1
  logic                flags_frozen;
  logic                flags_kept;

  // events, registered at the ports
  logic                upd_valid_r;
  logic  [ FLOW_W-1:0] upd_flow_r;
  logic  [ PORT_W-1:0] upd_port_r;
  logic                upd_send_r;
  logic                upd_freeze_r;
  logic                dec_valid_r;
  logic  [ FLOW_W-1:0] dec_flow_r;
  logic                dec_timeout_r;
  logic                resume_valid_r;
  logic  [ FLOW_W-1:0] resume_flow_r;
  logic                resume_repin_r;

  // update read-modify-write
  logic                upd_inc;
  logic                u1_valid_r;
  logic  [ FLOW_W-1:0] u1_flow_r;
  logic  [ PORT_W-1:0] u1_port_r;
  logic  [COUNT_W-1:0] u1_base;
  disp_t               u1_new;
  logic                uw_valid_r;
  logic  [ FLOW_W-1:0] uw_flow_r;
  disp_t               uw_data_r;

  // decrement read-modify-write
  logic                d1_valid_r;
  logic  [ FLOW_W-1:0] d1_flow_r;
  logic  [COUNT_W-1:0] d1_base;
  logic  [COUNT_W-1:0] d1_new;
  logic                dw_valid_r;
  logic  [ FLOW_W-1:0] dw_flow_r;
  logic  [COUNT_W-1:0] dw_data_r;

  // lookup
  logic                l1_valid_r;
  logic  [ FLOW_W-1:0] l1_flow_r;
  disp_t               l1_base;
  logic  [COUNT_W-1:0] l1_ret;
  logic  [        1:0] l1_inc;
  logic  [        1:0] l1_dec;
  logic  [COUNT_W-1:0] l1_diff;
  logic  [ PORT_W-1:0] l1_port;
  logic                l1_frozen;
  logic                l1_kept;
  logic                l1_busy;
  logic                l2_valid_r;
  logic  [COUNT_W-1:0] l2_diff_r;
  logic  [ PORT_W-1:0] l2_port_r;
  logic                l2_frozen_r;
  logic                l2_busy_r;

  // events on one flow this cycle
  logic                ev_freeze;
  logic                ev_timeout;
  logic                ev_resume;
  logic                ev_repin;

  // events, registered at the ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r    <= 1'b0;
      dec_valid_r    <= 1'b0;
      resume_valid_r <= 1'b0;
    end else begin
      upd_valid_r    <= i_upd_valid;
      dec_valid_r    <= i_dec_valid;
      resume_valid_r <= i_resume_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_flow_r     <= i_upd_flow;
    upd_port_r     <= i_upd_port;
    upd_send_r     <= i_upd_send;
    upd_freeze_r   <= i_upd_freeze;
    dec_flow_r     <= i_dec_flow;
    dec_timeout_r  <= i_dec_timeout;
    resume_flow_r  <= i_resume_flow;
    resume_repin_r <= i_resume_repin;
  end

  assign upd_inc = upd_valid_r && upd_send_r;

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

  // update stage 1: the previous write is not yet visible in the RAM
  assign u1_base = (uw_valid_r && uw_flow_r == u1_flow_r) ? uw_data_r.sent : sent_upd_rdata;
  assign u1_new = '{port: u1_port_r, sent: u1_base + 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid_r <= 1'b0;
      uw_valid_r <= 1'b0;
    end else begin
      u1_valid_r <= upd_inc;
      uw_valid_r <= u1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    u1_flow_r <= upd_flow_r;
    u1_port_r <= upd_port_r;
    uw_flow_r <= u1_flow_r;
    uw_data_r <= u1_new;
  end

  assign disp_wr_en   = init_busy_r || u1_valid_r;
  assign disp_wr_addr = init_busy_r ? init_idx_r : u1_flow_r;
  assign disp_wr_data = init_busy_r ? '0 : u1_new;

  brg_ram_2p #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(DISP_W)
  ) u_disp_lk (
      .i_clk    (i_clk),
      .i_wr_en  (disp_wr_en),
      .i_wr_addr(disp_wr_addr),
      .i_wr_data(disp_wr_data),
      .i_rd_en  (i_lk_valid),
      .i_rd_addr(i_lk_flow),
      .o_rd_data(disp_lk_rdata)
  );

  // the update copy holds only the sent count
  brg_ram_2p #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(COUNT_W)
  ) u_sent_upd (
      .i_clk    (i_clk),
      .i_wr_en  (disp_wr_en),
      .i_wr_addr(disp_wr_addr),
      .i_wr_data(disp_wr_data.sent),
      .i_rd_en  (upd_inc),
      .i_rd_addr(upd_flow_r),
      .o_rd_data(sent_upd_rdata)
  );

  // decrement stage 1
  assign d1_base = (dw_valid_r && dw_flow_r == d1_flow_r) ? dw_data_r : ret_dec_rdata;
  assign d1_new  = d1_base + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      dw_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= dec_valid_r;
      dw_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_flow_r <= dec_flow_r;
    dw_flow_r <= d1_flow_r;
    dw_data_r <= d1_new;
  end

  assign ret_wr_en   = init_busy_r || d1_valid_r;
  assign ret_wr_addr = init_busy_r ? init_idx_r : d1_flow_r;
  assign ret_wr_data = init_busy_r ? '0 : d1_new;

  brg_ram_2p #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(COUNT_W)
  ) u_ret_lk (
      .i_clk    (i_clk),
      .i_wr_en  (ret_wr_en),
      .i_wr_addr(ret_wr_addr),
      .i_wr_data(ret_wr_data),
      .i_rd_en  (i_lk_valid),
      .i_rd_addr(i_lk_flow),
      .o_rd_data(ret_lk_rdata)
  );

  brg_ram_2p #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(COUNT_W)
  ) u_ret_dec (
      .i_clk    (i_clk),
      .i_wr_en  (ret_wr_en),
      .i_wr_addr(ret_wr_addr),
      .i_wr_data(ret_wr_data),
      .i_rd_en  (dec_valid_r),
      .i_rd_addr(dec_flow_r),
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
      .i_freeze_valid (upd_valid_r && upd_freeze_r),
      .i_freeze_flow  (upd_flow_r),
      .i_timeout_valid(dec_valid_r && dec_timeout_r),
      .i_timeout_flow (dec_flow_r),
      .i_lk_valid     (i_lk_valid),
      .i_lk_flow      (i_lk_flow),
      .o_lk_frozen    (flags_frozen),
      .o_lk_kept      (flags_kept)
  );

  // lookup stage 1: RAM data misses the writes of the previous cycle and
  // every registered update or decrement since the read
  assign l1_base = (uw_valid_r && uw_flow_r == l1_flow_r) ? uw_data_r : disp_lk_rdata;
  assign l1_ret = (dw_valid_r && dw_flow_r == l1_flow_r) ? dw_data_r : ret_lk_rdata;
  assign l1_inc = 2'(u1_valid_r && u1_flow_r == l1_flow_r) + 2'(upd_inc && upd_flow_r == l1_flow_r);
  assign l1_dec = 2'(d1_valid_r && d1_flow_r == l1_flow_r)
      + 2'(dec_valid_r && dec_flow_r == l1_flow_r);
  assign l1_diff = l1_base.sent - l1_ret + COUNT_W'(l1_inc) - COUNT_W'(l1_dec);

  always_comb begin
    l1_port = l1_base.port;
    if (u1_valid_r && u1_flow_r == l1_flow_r) begin
      l1_port = u1_port_r;
    end
    if (upd_inc && upd_flow_r == l1_flow_r) begin
      l1_port = upd_port_r;
    end
  end

  assign ev_freeze = (upd_valid_r && upd_freeze_r && upd_flow_r == l1_flow_r)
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !i_lk_valid && !i_upd_valid && !i_dec_valid && !i_resume_valid)
  else $error("brg_ord_tbl: access during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> i_upd_send != i_upd_freeze)
  else $error("brg_ord_tbl: update is neither a send nor a freeze, or both");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lk_valid |-> 32'(l2_diff_r) <= NUM_PKT_IDS)
  else $error("brg_ord_tbl: outstanding count %0d out of range", l2_diff_r);

endmodule
