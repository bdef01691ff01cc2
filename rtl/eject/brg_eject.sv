module brg_eject
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int NUM_PORTS    = brg_pkg::NUM_PORTS,
    parameter int PF_DEPTH     = 3,
    parameter int REQ_WAIT     = 4,
    parameter int ARRIVE_WAIT  = 4,
    parameter int RESULT_IDX_W = brg_pkg::TICKET_W
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic                                                          i_run,
    // shared register block, nothing in it concerns ejection
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // ingress read interfaces
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_valid,
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_done,
    input  rx_meta_t [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_meta,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_q_below_reserve,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][   TICKET_W-1:0] i_q_succ_ticket,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_q_head_succ,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_q_head_app,
    output logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  o_rd_req,
    output logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][      DVC_W-1:0] o_rd_vc,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_grant,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_valid,
    input  rx_meta_t [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_meta,
    input  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][     FLIT_W-1:0] i_rd_data,
    // host ejection
    output logic     [NUM_STREAMS-1:0]                                    o_ej_tvalid,
    input  logic     [NUM_STREAMS-1:0]                                    i_ej_tready,
    output logic     [NUM_STREAMS-1:0][      FLIT_W-1:0]                  o_ej_tdata,
    output logic     [NUM_STREAMS-1:0][      KEEP_W-1:0]                  o_ej_tkeep,
    output logic     [NUM_STREAMS-1:0]                                    o_ej_tlast,
    output logic     [NUM_STREAMS-1:0]                                    o_ej_tuser,
    // match results, always taken
    input  logic                                                          i_mres_valid,
    input  mres_t                                                         i_mres,
    // deliveries: to brg_mctl (MSG packets only) and to brg_e2e (every packet acked)
    output logic     [NUM_STREAMS-1:0]                                    o_mdlv_valid,
    output mdlv_t    [NUM_STREAMS-1:0]                                    o_mdlv,
    output logic     [NUM_STREAMS-1:0]                                    o_dlv_valid,
    output dlv_ack_t [NUM_STREAMS-1:0]                                    o_dlv,
    input  logic     [NUM_STREAMS-1:0]                                    i_dlv_ready
);

  localparam int NUM_TICKETS = 1 << TICKET_W;
  localparam int RES_W = $bits(match_status_e) + HANDLE_W;

  typedef struct packed {
    match_status_e       status;
    logic [HANDLE_W-1:0] handle;
  } res_t;

  // per-port result tables, one copy per stream
  logic [NUM_PORTS-1:0][(1 << RESULT_IDX_W)-1:0] res_flag_r;
  logic [NUM_PORTS-1:0][NUM_TICKETS-1:0] res_valid_r;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_arriving;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_succ_arriving;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_present;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_present_r;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_succ_r;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_rd;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_take;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][TICKET_W-1:0] res_ticket;
  res_t [NUM_PORTS-1:0][NUM_STREAMS-1:0] res_rd_data;
  res_t res_wr_data;

  // fills, with the header beat formed on the way into the prefetch buffers
  logic [NUM_STREAMS-1:0][NUM_PORTS-1:0][FLIT_W-1:0] fill_data;
  logic [NUM_STREAMS-1:0][NUM_PORTS-1:0] fill_valid;
  rx_meta_t [NUM_STREAMS-1:0][NUM_PORTS-1:0] fill_meta;

  // engine connections
  logic [NUM_STREAMS-1:0][NUM_PORTS-1:0] engine_rd_req;
  logic [NUM_STREAMS-1:0][NUM_PORTS-1:0][DVC_W-1:0] engine_rd_vc;

  assign res_wr_data = '{status: match_status_e'(i_mres.status), handle: i_mres.handle};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      // Result presence for the request queue head of the stream, looked up (a select over the
      // ticket range) one cycle ahead from registers only. The lookup for the head serves while
      // the head stays. For the flit behind the head the ticket comes from the ingress link
      // registers, so a head that the last read replaced by its successor has its lookup ready in
      // its first cycle. A head that an append placed in an empty queue waits for its own lookup
      // in the next cycle. A result arriving for either ticket is compared directly in the lookup.
      assign res_arriving[p][s] = i_mres_valid && (32'(i_mres.port) == p) &&
          (i_mres.ticket == i_q_meta[p][DVC_REQ][s].ticket);
      assign res_succ_arriving[p][s] = i_mres_valid && (32'(i_mres.port) == p) &&
          (i_mres.ticket == i_q_succ_ticket[p][s]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          res_present_r[p][s] <= 1'b0;
          res_succ_r[p][s] <= 1'b0;
        end else begin
          res_present_r[p][s] <= res_valid_r[p][i_q_meta[p][DVC_REQ][s].ticket] ||
              res_arriving[p][s];
          res_succ_r[p][s] <= res_valid_r[p][i_q_succ_ticket[p][s]] || res_succ_arriving[p][s];
        end
      end

      always_comb begin
        if (i_q_head_succ[p][s]) begin
          res_present[p][s] = res_succ_r[p][s];
        end else if (i_q_head_app[p][s]) begin
          res_present[p][s] = 1'b0;
        end else begin
          res_present[p][s] = res_present_r[p][s];
        end
      end

      // a read of a message header takes its result
      assign res_rd[p][s] = o_rd_req[p][s] && i_rd_grant[p][s];
      assign res_ticket[p][s] = i_q_meta[p][o_rd_vc[p][s]][s].ticket;
      assign res_take[p][s] = res_rd[p][s] && (o_rd_vc[p][s] == DVC_REQ) &&
          i_q_meta[p][DVC_REQ][s].head && i_q_meta[p][DVC_REQ][s].msg;

      brg_ram_2p #(
          .DEPTH(1 << RESULT_IDX_W),
          .WIDTH(RES_W)
      ) u_results (
          .i_clk    (i_clk),
          .i_wr_en  (i_mres_valid && (32'(i_mres.port) == p)),
          .i_wr_addr(i_mres.ticket[RESULT_IDX_W-1:0]),
          .i_wr_data(res_wr_data),
          .i_rd_en  (res_rd[p][s]),
          .i_rd_addr(res_ticket[p][s][RESULT_IDX_W-1:0]),
          .o_rd_data(res_rd_data[p][s])
      );

      // header beat: fields as received, then status and handle; the CRC is dropped
      always_comb begin
        eject_hdr_t beat;
        beat = '0;
        beat.hdr = hdr_t'(i_rd_data[p][s][HDR_FIELDS_W-1:0]);
        beat.status = MST_NONE;
        if (i_rd_meta[p][s].msg) begin
          beat.status = res_rd_data[p][s].status;
          beat.handle = res_rd_data[p][s].handle;
        end
        if (i_rd_meta[p][s].err) begin
          fill_data[s][p] = '0;
        end else if (i_rd_meta[p][s].head) begin
          fill_data[s][p] = beat;
        end else begin
          fill_data[s][p] = i_rd_data[p][s];
        end
      end

      assign fill_valid[s][p] = i_rd_valid[p][s];
      assign fill_meta[s][p] = i_rd_meta[p][s];
      assign o_rd_req[p][s] = engine_rd_req[s][p];
      assign o_rd_vc[p][s] = engine_rd_vc[s][p];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        res_flag_r[p] <= '0;
      end else begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (res_take[p][s]) begin
            res_flag_r[p][res_ticket[p][s][RESULT_IDX_W-1:0]] <= 1'b0;
          end
        end
        if (i_mres_valid && (32'(i_mres.port) == p)) begin
          res_flag_r[p][i_mres.ticket[RESULT_IDX_W-1:0]] <= 1'b1;
        end
      end
    end

    // A table smaller than the ticket range is repeated across it, so the lookups by the whole
    // ticket find the entry of its low bits.
    assign res_valid_r[p] = {(1 << (TICKET_W - RESULT_IDX_W)) {res_flag_r[p]}};
  end

  // one engine per host stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_engine
    logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] q_valid;
    logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] q_done;
    rx_meta_t [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] q_meta;
    logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0] q_other;
    logic [NUM_PORTS-1:0] other_below_reserve;
    logic [NUM_PORTS-1:0] own_at_reserve;
    logic [NUM_PORTS-1:0] present;
    logic [NUM_PORTS-1:0] rd_grant;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        other_below_reserve[p] = 1'b1;
        own_at_reserve[p] = !i_q_below_reserve[p][s];
        for (int o = 0; o < NUM_STREAMS; o++) begin
          if (o != s) begin
            other_below_reserve[p] = other_below_reserve[p] && i_q_below_reserve[p][o];
          end
        end
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          q_valid[p][v] = i_q_valid[p][v][s];
          q_done[p][v]  = i_q_done[p][v][s];
          q_meta[p][v]  = i_q_meta[p][v][s];
          q_other[p][v] = 1'b0;
          for (int o = 0; o < NUM_STREAMS; o++) begin
            if (o != s) begin
              q_other[p][v] = q_other[p][v] || i_q_valid[p][v][o];
            end
          end
        end
        present[p]  = res_present[p][s];
        rd_grant[p] = i_rd_grant[p][s];
      end
    end

    brg_eject_engine #(
        .NUM_PORTS  (NUM_PORTS),
        .PF_DEPTH   (PF_DEPTH),
        .REQ_WAIT   (REQ_WAIT),
        .ARRIVE_WAIT(ARRIVE_WAIT)
    ) u_engine (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_q_valid            (q_valid),
        .i_q_done             (q_done),
        .i_q_meta             (q_meta),
        .i_q_other            (q_other),
        .i_other_below_reserve(other_below_reserve),
        .i_own_at_reserve     (own_at_reserve),
        .i_res_present        (present),
        .o_rd_req             (engine_rd_req[s]),
        .o_rd_vc              (engine_rd_vc[s]),
        .i_rd_grant           (rd_grant),
        .i_fill_valid         (fill_valid[s]),
        .i_fill_meta          (fill_meta[s]),
        .i_fill_data          (fill_data[s]),
        .o_tvalid             (o_ej_tvalid[s]),
        .i_tready             (i_ej_tready[s]),
        .o_tdata              (o_ej_tdata[s]),
        .o_tkeep              (o_ej_tkeep[s]),
        .o_tlast              (o_ej_tlast[s]),
        .o_tuser              (o_ej_tuser[s]),
        .o_mdlv_valid         (o_mdlv_valid[s]),
        .o_mdlv               (o_mdlv[s]),
        .o_dlv_valid          (o_dlv_valid[s]),
        .o_dlv                (o_dlv[s]),
        .i_dlv_ready          (i_dlv_ready[s])
    );
  end

  // assertions
  initial begin
    assert (RESULT_IDX_W >= 1 && RESULT_IDX_W <= TICKET_W)
    else $error("brg_eject: result table wider than the ticket");
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_res_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mres_valid && (32'(i_mres.port) == p) |-> !res_valid_r[p][i_mres.ticket])
    else $error("brg_eject: result for port %0d ticket %0d arrived twice", p, i_mres.ticket);

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_take_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          res_take[p][s] |-> res_valid_r[p][res_ticket[p][s]])
      else $error("brg_eject: message on port %0d started without its result", p);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> o_ej_tvalid == '0)
  else $error("brg_eject: host beat offered before the block runs");

endmodule
