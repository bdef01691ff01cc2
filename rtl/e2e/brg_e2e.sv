module brg_e2e
  import brg_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int NUM_IDS = brg_pkg::NUM_PKT_IDS,
    parameter int FLOW_W = brg_pkg::FLOW_W,
    parameter int ACK_SLOTS = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_init_done,
    input  logic                       i_run,
    /* verilator lint_off UNUSEDSIGNAL */
    // the whole configuration is passed to every unit, this one reads four fields
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // allocation, see brg_host_tx; i_id_valid held low during the quiet time
    output logic                       o_id_valid,
    output logic     [   PKT_ID_W-1:0] o_id,
    output logic     [      GEN_W-1:0] o_id_gen,
    input  logic                       i_id_take,
    input  trk_rec_t                   i_id_rec,
    // ack flits from each ingress
    input  logic     [  NUM_PORTS-1:0] i_ack_valid,
    input  ack_t     [  NUM_PORTS-1:0] i_ack,
    output logic     [  NUM_PORTS-1:0] o_ack_ready,
    // delivered packets from brg_eject, to be acked
    input  logic     [NUM_STREAMS-1:0] i_dlv_valid,
    input  dlv_ack_t [NUM_STREAMS-1:0] i_dlv,
    output logic     [NUM_STREAMS-1:0] o_dlv_ready,
    // ack records to the egress ports, two port choices per cycle
    input  logic     [            1:0] i_ack_port_valid,
    input  logic     [1:0][PORT_W-1:0] i_ack_port,
    output logic     [  NUM_PORTS-1:0] o_ackrec_valid,
    output ack_rec_t [  NUM_PORTS-1:0] o_ackrec,
    input  logic     [  NUM_PORTS-1:0] i_ackrec_ready,
    // flow table
    output logic                       o_flow_dec_valid,
    output logic     [     FLOW_W-1:0] o_flow_dec_flow,
    output logic     [    CLASS_W-1:0] o_flow_dec_cls,
    output logic                       o_flow_dec_timeout,
    // events and status
    output logic                       o_evt_valid,
    output evt_t                       o_evt,
    input  logic                       i_evt_ready,
    output logic     [     PKT_ID_W:0] o_ids_free,
    output logic                       o_stale_ack          // pulse per ack with a stale generation
);

  localparam int TS_W = TIMER_W + 1;
  localparam int TICK_W = $clog2(TIME_TICK_CYCLES);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PAIR_CNT_W = $clog2(ACK_PAIRS + 1);
  localparam int FLIT_QUEUE = 2;

  typedef struct packed {
    logic [PAIR_CNT_W-1:0]     count;
    ack_pair_t [ACK_PAIRS-1:0] pairs;
  } ack_flit_t;

  // time base
  logic      [              TICK_W-1:0] tick_cnt_r;
  logic                                 tick;
  logic      [                TS_W-1:0] now_r;

  // quiet time after reset
  logic      [             TIMER_W-1:0] quiet_ticks_r;
  logic                                 quiet_done_r;
  logic                                 init_done;
  logic                                 accept;

  // ack intake
  logic      [           NUM_PORTS-1:0] ack_grant;
  logic      [          PORT_IDX_W-1:0] ack_grant_idx;
  logic                                 ack_any;
  logic                                 ack_load;
  logic                                 flit_push;
  logic                                 flit_push_ready;
  ack_flit_t                            flit_push_data;
  logic                                 flit_valid;
  logic                                 flit_pop;
  ack_flit_t                            flit_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is not needed, push ready says enough
  logic      [$clog2(FLIT_QUEUE+1)-1:0] flit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 cur_load;
  logic                                 cur_valid_r;
  logic      [          PAIR_CNT_W-1:0] cur_left_r;
  ack_pair_t [           ACK_PAIRS-1:0] cur_pairs_r;
  logic                                 pair_ready;
  logic                                 pair_last;
  logic      [          PAIR_CNT_W-1:0] load_count;

  // time base: ticks of TIME_TICK_CYCLES from the end of the init sweep
  assign tick = i_run && (tick_cnt_r == TICK_W'(TIME_TICK_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      tick_cnt_r <= '0;
    end else begin
      tick_cnt_r <= tick_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else if (tick) begin
      now_r <= now_r + 1'b1;
    end
  end

  // quiet time: compared every cycle with the register, then kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      quiet_ticks_r <= '0;
      quiet_done_r  <= 1'b0;
    end else begin
      if (tick && quiet_ticks_r != '1) begin
        quiet_ticks_r <= quiet_ticks_r + 1'b1;
      end
      if (quiet_ticks_r >= i_cfg.quiet) begin
        quiet_done_r <= 1'b1;
      end
    end
  end

  assign accept = i_run && quiet_done_r && init_done;
  assign o_init_done = init_done;

  // ack intake: flits go through a two-entry queue and then one pair per
  // cycle to the free pipeline; during the quiet time every flit is dropped
  // whole. The queue keeps the tracker's stall off the ready outputs.
  brg_rr_arb #(
      .N(NUM_PORTS)
  ) u_ack_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ack_valid & {NUM_PORTS{i_run}}),
      .i_take     (ack_load),
      .o_grant    (ack_grant),
      .o_grant_idx(ack_grant_idx),
      .o_valid    (ack_any)
  );

  assign ack_load = ack_any && (!accept || flit_push_ready);
  assign o_ack_ready = ack_grant & {NUM_PORTS{ack_load}};

  // a count above eight is taken as eight, a flit with count zero is dropped
  always_comb begin
    load_count = PAIR_CNT_W'(i_ack[ack_grant_idx].count);
    if (i_ack[ack_grant_idx].count > 4'(ACK_PAIRS)) begin
      load_count = PAIR_CNT_W'(ACK_PAIRS);
    end
  end

  assign flit_push = ack_load && accept && load_count != '0;
  assign flit_push_data.count = load_count;
  assign flit_push_data.pairs = i_ack[ack_grant_idx].pairs;

  brg_fifo #(
      .WIDTH($bits(ack_flit_t)),
      .DEPTH(FLIT_QUEUE)
  ) u_flits (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(flit_push),
      .o_push_ready(flit_push_ready),
      .i_push_data (flit_push_data),
      .o_pop_valid (flit_valid),
      .i_pop_ready (flit_pop),
      .o_pop_data  (flit_head),
      .o_count     (flit_count)
  );

  assign pair_last = cur_valid_r && pair_ready && cur_left_r == PAIR_CNT_W'(1);
  assign cur_load  = accept && flit_valid && (!cur_valid_r || pair_last);
  assign flit_pop  = cur_load || (!accept && flit_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (!accept) begin
      cur_valid_r <= 1'b0;
    end else if (cur_load) begin
      cur_valid_r <= 1'b1;
    end else if (pair_last) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_load) begin
      cur_left_r  <= flit_head.count;
      cur_pairs_r <= flit_head.pairs;
    end else if (cur_valid_r && pair_ready) begin
      cur_left_r  <= cur_left_r - 1'b1;
      cur_pairs_r <= cur_pairs_r >> $bits(ack_pair_t);
    end
  end

  // tracker, free pipeline, scanner and events
  brg_e2e_track #(
      .NUM_IDS(NUM_IDS),
      .FLOW_W (FLOW_W),
      .TS_W   (TS_W)
  ) u_track (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (init_done),
      .i_run             (i_run),
      .i_alloc_enable    (accept),
      .i_timeout         (i_cfg.timeout),
      .i_ack_evt_enable  (i_cfg.evt_enable[EVT_ACK]),
      .i_now             (now_r),
      .o_id_valid        (o_id_valid),
      .o_id              (o_id),
      .o_id_gen          (o_id_gen),
      .i_id_take         (i_id_take),
      .i_id_rec          (i_id_rec),
      .i_ack_valid       (cur_valid_r),
      .i_ack_pair        (cur_pairs_r[0]),
      .o_ack_ready       (pair_ready),
      .o_flow_dec_valid  (o_flow_dec_valid),
      .o_flow_dec_flow   (o_flow_dec_flow),
      .o_flow_dec_cls    (o_flow_dec_cls),
      .o_flow_dec_timeout(o_flow_dec_timeout),
      .o_evt_valid       (o_evt_valid),
      .o_evt             (o_evt),
      .i_evt_ready       (i_evt_ready),
      .o_ids_free        (o_ids_free),
      .o_stale_ack       (o_stale_ack)
  );

  // acks for delivered packets
  brg_e2e_coal #(
      .NUM_PORTS(NUM_PORTS),
      .SLOTS    (ACK_SLOTS)
  ) u_coal (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (i_run),
      .i_ack_timer     (i_cfg.ack_timer),
      .i_dlv_valid     (i_dlv_valid),
      .i_dlv           (i_dlv),
      .o_dlv_ready     (o_dlv_ready),
      .i_ack_port_valid(i_ack_port_valid),
      .i_ack_port      (i_ack_port),
      .o_ackrec_valid  (o_ackrec_valid),
      .o_ackrec        (o_ackrec),
      .i_ackrec_ready  (i_ackrec_ready)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> o_ack_ready == '0)
  else $error("brg_e2e: ack taken before run");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept |-> !o_id_valid)
  else $error("brg_e2e: ID offered during the quiet time");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ack_ready))
  else $error("brg_e2e: two ack flits taken in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> cur_left_r != '0 && 32'(cur_left_r) <= ACK_PAIRS)
  else $error("brg_e2e: ack flit pair count out of range");

endmodule
