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
  logic                l2_valid_r;
  logic  [ FLOW_W-1:0] l2_flow_r;
  logic  [COUNT_W-1:0] l2_diff_r;
  logic  [ PORT_W-1:0] l2_port_r;
  logic                l2_frozen_r;
  logic                l2_kept_r;
  logic  [COUNT_W-1:0] l2_diff;

  // events on one flow this cycle
  logic                ev_freeze;
  logic                ev_timeout;
  logic                ev_resume;
  logic                ev_repin;

  assign upd_inc = i_upd_valid && i_upd_send;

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
    u1_flow_r <= i_upd_flow;
    u1_port_r <= i_upd_port;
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
      .i_rd_addr(i_upd_flow),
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
      d1_valid_r <= i_dec_valid;
      dw_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_flow_r <= i_dec_flow;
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
      .i_rd_en  (i_dec_valid),
      .i_rd_addr(i_dec_flow),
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
      .i_resume_valid (i_resume_valid),
      .i_resume_flow  (i_resume_flow),
      .i_resume_repin (i_resume_repin),
      .i_freeze_valid (i_upd_valid && i_upd_freeze),
      .i_freeze_flow  (i_upd_flow),
      .i_timeout_valid(i_dec_valid && i_dec_timeout),
      .i_timeout_flow (i_dec_flow),
      .i_lk_valid     (i_lk_valid),
      .i_lk_flow      (i_lk_flow),
      .o_lk_frozen    (flags_frozen),
      .o_lk_kept      (flags_kept)
  );

  // lookup stage 1: RAM data misses the writes of the previous cycle and
  // every update or decrement presented since the read
  assign l1_base = (uw_valid_r && uw_flow_r == l1_flow_r) ? uw_data_r : disp_lk_rdata;
  assign l1_ret = (dw_valid_r && dw_flow_r == l1_flow_r) ? dw_data_r : ret_lk_rdata;
  assign l1_inc = 2'(u1_valid_r && u1_flow_r == l1_flow_r) + 2'(upd_inc && i_upd_flow == l1_flow_r);
  assign l1_dec = 2'(d1_valid_r && d1_flow_r == l1_flow_r)
      + 2'(i_dec_valid && i_dec_flow == l1_flow_r);
  assign l1_diff = l1_base.sent - l1_ret + COUNT_W'(l1_inc) - COUNT_W'(l1_dec);

  always_comb begin
    l1_port = l1_base.port;
    if (u1_valid_r && u1_flow_r == l1_flow_r) begin
      l1_port = u1_port_r;
    end
    if (upd_inc && i_upd_flow == l1_flow_r) begin
      l1_port = i_upd_port;
    end
  end

  assign ev_freeze = (i_upd_valid && i_upd_freeze && i_upd_flow == l1_flow_r)
      || (i_dec_valid && i_dec_timeout && i_dec_flow == l1_flow_r);
  assign ev_timeout = i_dec_valid && i_dec_timeout && i_dec_flow == l1_flow_r;
  assign ev_resume = i_resume_valid && i_resume_flow == l1_flow_r;
  assign ev_repin = ev_resume && i_resume_repin;
  assign l1_frozen = ev_freeze || (flags_frozen && !ev_resume);
  assign l1_kept = ev_timeout || (flags_kept && !ev_repin);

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
    l2_flow_r   <= l1_flow_r;
    l2_diff_r   <= l1_diff;
    l2_port_r   <= l1_port;
    l2_frozen_r <= l1_frozen;
    l2_kept_r   <= l1_kept;
  end

  // lookup stage 2: add what is presented in the cycle of the result
  assign l2_diff = l2_diff_r + COUNT_W'(upd_inc && i_upd_flow == l2_flow_r)
      - COUNT_W'(i_dec_valid && i_dec_flow == l2_flow_r);

  always_comb begin
    o_lk_valid  = l2_valid_r;
    o_lk_port   = l2_port_r;
    o_lk_frozen = l2_frozen_r;
    o_lk_busy   = 1'b0;
    if (upd_inc && i_upd_flow == l2_flow_r) begin
      o_lk_port = i_upd_port;
    end
    if (i_resume_valid && i_resume_flow == l2_flow_r) begin
      o_lk_frozen = 1'b0;
    end
    if ((i_upd_valid && i_upd_freeze && i_upd_flow == l2_flow_r)
        || (i_dec_valid && i_dec_timeout && i_dec_flow == l2_flow_r)) begin
      o_lk_frozen = 1'b1;
    end
    if (i_dec_valid && i_dec_timeout && i_dec_flow == l2_flow_r) begin
      o_lk_busy = 1'b1;
    end else if (i_resume_valid && i_resume_repin && i_resume_flow == l2_flow_r) begin
      o_lk_busy = (l2_diff != '0);
    end else begin
      o_lk_busy = (l2_diff != '0) || l2_kept_r;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !i_lk_valid && !i_upd_valid && !i_dec_valid && !i_resume_valid)
  else $error("brg_ord_tbl: access during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> i_upd_send != i_upd_freeze)
  else $error("brg_ord_tbl: update is neither a send nor a freeze, or both");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lk_valid |-> 32'(l2_diff) <= NUM_PKT_IDS)
  else $error("brg_ord_tbl: outstanding count %0d out of range", l2_diff);

endmodule
