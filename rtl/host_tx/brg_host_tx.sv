module brg_host_tx
  import brg_pkg::*;
  import brg_host_tx_pkg::*;
#(
    parameter int NUM_PORTS     = brg_pkg::NUM_PORTS,
    parameter int BUF_FLITS     = brg_pkg::HOSTTX_FLITS,
    parameter int CLASS_RESERVE = brg_pkg::HOSTTX_CLASS_RESERVE,
    parameter int FLOW_W        = brg_pkg::FLOW_W
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_run,
    // shared register block, only enable and local_nid are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // class map writes and ordered counts (brg_csr)
    input  logic                                              i_class_wr_valid,
    input  logic     [NUM_CLASSES-1:0]                        i_class_wr_map,
    output logic                                              o_class_wr_done,
    output logic     [NUM_CLASSES-1:0]                        o_class_wr_refused,
    output logic     [NUM_CLASSES-1:0]                        o_class_map,
    output logic     [NUM_CLASSES-1:0][ ORD_COUNT_W-1:0]      o_ord_count,
    // host injection
    input  logic     [NUM_STREAMS-1:0]                        i_inj_tvalid,
    output logic     [NUM_STREAMS-1:0]                        o_inj_tready,
    input  logic     [NUM_STREAMS-1:0][      FLIT_W-1:0]      i_inj_tdata,
    // the declared length governs, so byte enables are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NUM_STREAMS-1:0][      KEEP_W-1:0]      i_inj_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_STREAMS-1:0]                        i_inj_tlast,
    input  logic     [NUM_STREAMS-1:0][       CMD_W-1:0]      i_inj_tuser,
    output logic     [NUM_STREAMS-1:0][ NUM_CLASSES-1:0]      o_inj_room,
    // packet ids (brg_e2e)
    input  logic                                              i_id_valid,
    input  logic     [   PKT_ID_W-1:0]                        i_id,
    input  logic     [      GEN_W-1:0]                        i_id_gen,
    output logic                                              o_id_take,
    output trk_rec_t                                          o_id_rec,
    // flow table (brg_ord_tbl)
    output logic                                              o_flow_lk_valid,
    output logic     [     FLOW_W-1:0]                        o_flow_lk_flow,
    input  logic                                              i_flow_lk_valid,
    input  logic     [     PORT_W-1:0]                        i_flow_lk_port,
    input  logic                                              i_flow_lk_busy,
    input  logic                                              i_flow_lk_frozen,
    // acks and timeouts as brg_e2e presents them to brg_ord_tbl
    input  logic                                              i_flow_dec_valid,
    input  logic     [     FLOW_W-1:0]                        i_flow_dec_flow,
    input  logic     [    CLASS_W-1:0]                        i_flow_dec_cls,
    output logic                                              o_flow_upd_valid,
    output logic     [     FLOW_W-1:0]                        o_flow_upd_flow,
    output logic     [     PORT_W-1:0]                        o_flow_upd_port,
    output logic                                              o_flow_upd_send,
    output logic                                              o_flow_upd_freeze,
    // port choice (brg_adapt)
    output logic                                              o_adapt_req_valid,
    output logic     [       VC_W-1:0]                        o_adapt_req_vc,
    output logic     [            6:0]                        o_adapt_req_flits,
    input  logic                                              i_adapt_valid,
    input  logic     [     PORT_W-1:0]                        i_adapt_port,
    input  logic     [  NUM_PORTS-1:0]                        i_port_down,
    // egress buffers
    input  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] i_egr_room,
    input  logic     [  NUM_PORTS-1:0][             7:0]      i_egr_rsp_spare,
    output logic     [  NUM_PORTS-1:0]                        o_egr_alloc_valid,
    output logic     [  NUM_PORTS-1:0][        VC_W-1:0]      o_egr_alloc_vc,
    output logic     [  NUM_PORTS-1:0][             6:0]      o_egr_alloc_flits,
    output logic     [  NUM_PORTS-1:0]                        o_egr_wr_valid,
    output logic     [  NUM_PORTS-1:0][      FLIT_W-1:0]      o_egr_wr_data,
    output side_t    [  NUM_PORTS-1:0]                        o_egr_wr_side,
    // events
    output logic                                              o_evt_valid,
    output evt_t                                              o_evt,
    input  logic                                              i_evt_ready
);

  // per stream
  logic accept;
  logic [NUM_STREAMS-1:0] ord_valid;
  logic [NUM_STREAMS-1:0][CLASS_W-1:0] ord_cls;
  logic [NUM_STREAMS-1:0][ORD_SEQ_W-1:0] ord_seq;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_valid;
  desc_t [NUM_STREAMS-1:0][NUM_CLASSES-1:0] head_desc;
  desc_t [NUM_STREAMS-1:0][NUM_CLASSES-1:0] next_desc;
  logic [NUM_STREAMS-1:0] front_evt_valid;
  evt_t [NUM_STREAMS-1:0] front_evt;
  logic [NUM_STREAMS-1:0] front_evt_ready;
  logic [NUM_STREAMS-1:0][FLITS_W-1:0] eng_rem;
  logic [NUM_STREAMS-1:0] eng_go;
  logic [NUM_STREAMS-1:0] eng_drop;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] eng_port;
  logic [NUM_STREAMS-1:0] out_valid;
  logic [NUM_STREAMS-1:0][FLIT_W-1:0] out_data;
  side_t [NUM_STREAMS-1:0] out_side;
  logic [NUM_STREAMS-1:0] out_behind;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] out_port;
  logic [NUM_PORTS-1:0][MERGE_COUNT_W-1:0] merge_count;

  // dispatch
  logic [NUM_STREAMS-1:0] pop_valid;
  logic [CLASS_W-1:0] pop_cls;
  logic [NUM_STREAMS-1:0] commit_valid;
  logic [CLASS_W-1:0] commit_cls;
  logic [NUM_STREAMS-1:0] rewind_valid;
  logic [CLASS_W-1:0] rewind_cls;
  logic [NUM_STREAMS-1:0][SLOT_W-1:0] rewind_hdr;
  logic [NUM_STREAMS-1:0] start_valid;
  start_t start;
  logic disp_evt_valid;
  logic [STREAM_W-1:0] disp_evt_stream;
  evt_t disp_evt;
  logic disp_evt_ready;
  logic [NUM_CLASSES-1:0] class_map;

  assign accept = i_run && i_cfg.enable;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic slot_valid;
    logic [SLOT_W-1:0] slot;
    logic slot_take;
    // the space accounting bounds the slots in use, so the free count is not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(BUF_FLITS+1)-1:0] free_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic wr_valid;
    logic [SLOT_W-1:0] wr_slot;
    logic [WORD_W-1:0] wr_word;
    logic rd_en;
    logic [SLOT_W-1:0] rd_slot;
    logic [FLIT_W-1:0] rd_data;
    logic [SLOT_W-1:0] link_r[BUF_FLITS];
    logic [SLOT_W-1:0] rd_link;
    logic free_valid;
    logic [SLOT_W-1:0] free_slot;
    logic cur_busy;
    logic [SLOT_W-1:0] cur_hdr;
    logic [FLITS_W-1:0] cur_count;
    logic enq_valid;
    logic [CLASS_W-1:0] enq_cls;
    desc_t enq_desc;
    logic rel_valid;
    release_t rel;

    brg_host_tx_front #(
        .BUF_FLITS    (BUF_FLITS),
        .CLASS_RESERVE(CLASS_RESERVE),
        .SOURCE       (4'(s))
    ) u_front (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_accept    (accept),
        .i_local_nid (i_cfg.local_nid),
        .i_class_rsp (class_map),
        .i_tvalid    (i_inj_tvalid[s]),
        .o_tready    (o_inj_tready[s]),
        .i_tdata     (i_inj_tdata[s]),
        .i_tlast     (i_inj_tlast[s]),
        .i_tuser     (i_inj_tuser[s]),
        .o_room      (o_inj_room[s]),
        .o_ord_valid (ord_valid[s]),
        .o_ord_cls   (ord_cls[s]),
        .i_ord_seq   (ord_seq[s]),
        .i_slot_valid(slot_valid),
        .i_slot      (slot),
        .o_slot_take (slot_take),
        .o_wr_valid  (wr_valid),
        .o_wr_slot   (wr_slot),
        .o_wr_word   (wr_word),
        .o_cur_busy  (cur_busy),
        .o_cur_hdr   (cur_hdr),
        .o_cur_count (cur_count),
        .o_enq_valid (enq_valid),
        .o_enq_cls   (enq_cls),
        .o_enq_desc  (enq_desc),
        .i_rel_valid (rel_valid),
        .i_rel       (rel),
        .o_evt_valid (front_evt_valid[s]),
        .o_evt       (front_evt[s]),
        .i_evt_ready (front_evt_ready[s])
    );

    brg_free_list #(
        .DEPTH(BUF_FLITS)
    ) u_free (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_alloc_valid(slot_valid),
        .o_alloc_idx  (slot),
        .i_alloc      (slot_take),
        .i_free       (free_valid),
        .i_free_idx   (free_slot),
        .o_free_count (free_count)
    );

    // flits
    brg_ram_2p #(
        .DEPTH(BUF_FLITS),
        .WIDTH(FLIT_W)
    ) u_buf (
        .i_clk    (i_clk),
        .i_wr_en  (wr_valid),
        .i_wr_addr(wr_slot),
        .i_wr_data(wr_word[FLIT_W-1:0]),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_slot),
        .o_rd_data(rd_data)
    );

    // Links to the next flit are kept in flops, so that the engine finds the
    // next read address without the buffer's read data. Not reset.
    always_ff @(posedge i_clk) begin
      if (wr_valid) begin
        link_r[wr_slot] <= wr_word[WORD_W-1:FLIT_W];
      end
    end

    assign rd_link = link_r[rd_slot];

    brg_host_tx_queue #(
        .BUF_FLITS(BUF_FLITS)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enq_valid   (enq_valid),
        .i_enq_cls     (enq_cls),
        .i_enq_desc    (enq_desc),
        .o_head_valid  (head_valid[s]),
        .o_head_desc   (head_desc[s]),
        .o_next_desc   (next_desc[s]),
        .i_pop_valid   (pop_valid[s]),
        .i_pop_cls     (pop_cls),
        .i_commit_valid(commit_valid[s]),
        .i_commit_cls  (commit_cls),
        .i_rewind_valid(rewind_valid[s]),
        .i_rewind_cls  (rewind_cls),
        .i_rewind_hdr  (rewind_hdr[s])
    );

    brg_host_tx_engine u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_start_valid(start_valid[s]),
        .i_start      (start),
        .o_rem        (eng_rem[s]),
        .o_go         (eng_go[s]),
        .o_drop       (eng_drop[s]),
        .o_port       (eng_port[s]),
        .i_cur_busy   (cur_busy),
        .i_cur_hdr    (cur_hdr),
        .i_cur_count  (cur_count),
        .o_rd_en      (rd_en),
        .o_rd_slot    (rd_slot),
        .i_rd_data    (rd_data),
        .i_rd_link    (rd_link),
        .o_free_valid (free_valid),
        .o_free_slot  (free_slot),
        .o_rel_valid  (rel_valid),
        .o_rel        (rel),
        .o_out_valid  (out_valid[s]),
        .o_out_data   (out_data[s]),
        .o_out_side   (out_side[s]),
        .o_out_behind (out_behind[s]),
        .o_out_port   (out_port[s])
    );
  end

  brg_host_tx_dispatch #(
      .NUM_PORTS(NUM_PORTS),
      .FLOW_W   (FLOW_W)
  ) u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run             (i_run),
      .i_class_wr_valid  (i_class_wr_valid),
      .i_class_wr_map    (i_class_wr_map),
      .o_class_wr_done   (o_class_wr_done),
      .o_class_wr_refused(o_class_wr_refused),
      .o_class_map       (class_map),
      .o_ord_count       (o_ord_count),
      .i_ord_valid      (ord_valid),
      .i_ord_cls        (ord_cls),
      .o_ord_seq        (ord_seq),
      .i_head_valid     (head_valid),
      .i_head_desc      (head_desc),
      .i_next_desc      (next_desc),
      .o_pop_valid      (pop_valid),
      .o_pop_cls        (pop_cls),
      .o_commit_valid   (commit_valid),
      .o_commit_cls     (commit_cls),
      .o_rewind_valid   (rewind_valid),
      .o_rewind_cls     (rewind_cls),
      .o_rewind_hdr     (rewind_hdr),
      .i_eng_rem        (eng_rem),
      .i_eng_go         (eng_go),
      .i_eng_drop       (eng_drop),
      .i_eng_port       (eng_port),
      .o_start_valid    (start_valid),
      .o_start          (start),
      .i_merge_count    (merge_count),
      .i_id_valid       (i_id_valid),
      .i_id             (i_id),
      .i_id_gen         (i_id_gen),
      .o_id_take        (o_id_take),
      .o_id_rec         (o_id_rec),
      .o_flow_lk_valid  (o_flow_lk_valid),
      .o_flow_lk_flow   (o_flow_lk_flow),
      .i_flow_lk_valid  (i_flow_lk_valid),
      .i_flow_lk_port   (i_flow_lk_port),
      .i_flow_lk_busy   (i_flow_lk_busy),
      .i_flow_lk_frozen (i_flow_lk_frozen),
      .i_flow_dec_valid (i_flow_dec_valid),
      .i_flow_dec_flow  (i_flow_dec_flow),
      .i_flow_dec_cls   (i_flow_dec_cls),
      .o_flow_upd_valid (o_flow_upd_valid),
      .o_flow_upd_flow  (o_flow_upd_flow),
      .o_flow_upd_port  (o_flow_upd_port),
      .o_flow_upd_send  (o_flow_upd_send),
      .o_flow_upd_freeze(o_flow_upd_freeze),
      .o_adapt_req_valid(o_adapt_req_valid),
      .o_adapt_req_vc   (o_adapt_req_vc),
      .o_adapt_req_flits(o_adapt_req_flits),
      .i_adapt_valid    (i_adapt_valid),
      .i_adapt_port     (i_adapt_port),
      .i_port_down      (i_port_down),
      .i_egr_room       (i_egr_room),
      .i_egr_rsp_spare  (i_egr_rsp_spare),
      .o_egr_alloc_valid(o_egr_alloc_valid),
      .o_egr_alloc_vc   (o_egr_alloc_vc),
      .o_egr_alloc_flits(o_egr_alloc_flits),
      .o_evt_valid      (disp_evt_valid),
      .o_evt_stream     (disp_evt_stream),
      .o_evt            (disp_evt),
      .i_evt_ready      (disp_evt_ready)
  );

  brg_host_tx_events u_events (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_front_valid(front_evt_valid),
      .i_front_evt  (front_evt),
      .o_front_ready(front_evt_ready),
      .i_disp_valid (disp_evt_valid),
      .i_disp_stream(disp_evt_stream),
      .i_disp_evt   (disp_evt),
      .o_disp_ready (disp_evt_ready),
      .o_evt_valid  (o_evt_valid),
      .o_evt        (o_evt),
      .i_evt_ready  (i_evt_ready)
  );

  assign o_class_map = class_map;

  // engine outputs to the egress ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_STREAMS-1:0] merge_valid;

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_source
      assign merge_valid[s] = out_valid[s] && (out_port[s] == PORT_W'(p));
    end

    brg_host_tx_merge u_merge (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (merge_valid),
        .i_data    (out_data),
        .i_side    (out_side),
        .i_behind  (out_behind),
        .o_count   (merge_count[p]),
        .o_wr_valid(o_egr_wr_valid[p]),
        .o_wr_data (o_egr_wr_data[p]),
        .o_wr_side (o_egr_wr_side[p])
    );
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_id_take |-> $onehot(o_egr_alloc_valid))
  else $error("brg_host_tx: id taken without an egress reservation");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_buf_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_stream[s].rd_en && g_stream[s].wr_valid && g_stream[s].rd_slot == g_stream[s].wr_slot))
    else $error("brg_host_tx: stream %0d reads the row it writes", s);
  end

endmodule
