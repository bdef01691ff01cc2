// the testbench mixes int arithmetic with field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_brg_rx;
  import brg_pkg::*;
  import brg_rx_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int S = NUM_STREAMS;
  localparam logic [NID_W-1:0] LOCAL_NID = 20'h1_2345;
  localparam int RSV = INGRESS_VC_RESERVE;
  localparam int SHR = INGRESS_FLITS - NUM_VCS * INGRESS_VC_RESERVE;
  localparam int MAX_PKTS = 4096;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic run;
  longint unsigned cycle = 0;
  cfg_t cfg;

  always #1 clk = !clk;

  // dut connections
  logic [P-1:0] rx_valid;
  logic [P-1:0][FLIT_W-1:0] rx_data;
  side_t [P-1:0] rx_side;
  logic [P-1:0] link_up;
  logic [P-1:0] port_now;
  logic [P-1:0] port_live;
  logic [P-1:0] peer_restart;
  logic [P-1:0] cr_sent;
  logic [P-1:0] cr_gate;
  logic [P-1:0] rx_ctrl_valid;
  ctrl_t [P-1:0] rx_ctrl;
  logic [P-1:0] cr_due;
  ctrl_t [P-1:0] cr;
  logic [P-1:0] ack_valid;
  logic [P-1:0] ack_ready;
  ack_t [P-1:0] ack;
  logic [P-1:0] mreq_valid;
  logic [P-1:0] mreq_ready;
  mreq_t [P-1:0] mreq;
  logic [P-1:0] evt_valid;
  logic [P-1:0] evt_ready;
  evt_t [P-1:0] evt;
  ing_cnt_t [P-1:0] cnt;
  logic [P-1:0][NUM_DATA_VCS-1:0][S-1:0] q_valid;
  logic [P-1:0][NUM_DATA_VCS-1:0][S-1:0] q_done;
  rx_meta_t [P-1:0][NUM_DATA_VCS-1:0][S-1:0] q_meta;
  logic [P-1:0][S-1:0] q_below_reserve;
  logic [P-1:0][S-1:0][TICKET_W-1:0] q_succ_ticket;
  logic [P-1:0][S-1:0] q_head_succ;
  logic [P-1:0][S-1:0] q_head_app;
  logic [P-1:0][S-1:0] rd_req;
  logic [P-1:0][S-1:0][DVC_W-1:0] rd_vc;
  logic [P-1:0][S-1:0] rd_grant;
  logic [P-1:0][S-1:0] rd_valid;
  rx_meta_t [P-1:0][S-1:0] rd_meta;
  logic [P-1:0][S-1:0][FLIT_W-1:0] rd_data;
  logic [S-1:0] ej_tvalid;
  logic [S-1:0] ej_tready;
  logic [S-1:0][FLIT_W-1:0] ej_tdata;
  logic [S-1:0][KEEP_W-1:0] ej_tkeep;
  logic [S-1:0] ej_tlast;
  logic [S-1:0] ej_tuser;
  logic mres_valid;
  mres_t mres;
  logic [S-1:0] mdlv_valid;
  mdlv_t [S-1:0] mdlv;
  logic [S-1:0] dlv_valid;
  dlv_ack_t [S-1:0] dlv;
  logic [S-1:0] dlv_ready;

  // own egress: a control flit goes when returns are due or an INIT_ACK is owed,
  // and takes o_cr only when it is due
  logic [P-1:0] ack_owed;
  logic [P-1:0][INIT_SEQ_W-1:0] ack_seq;
  logic [P-1:0] rx_init_d1;
  logic [P-1:0][INIT_SEQ_W-1:0] rx_seq_d1;
  logic [P-1:0] ctrl_issue;

  assign ctrl_issue = (cr_due | ack_owed) & cr_gate & link_up;
  assign cr_sent = ctrl_issue & cr_due;

  // link state as brg_csr gives it: in this cycle, and registered once
  assign port_now = link_up & {P{run}};

  always @(posedge clk) port_live <= rst_n ? port_now : '0;

  for (genvar p = 0; p < P; p++) begin : g_ingress
    brg_ingress #(
        .PORT(PORT_W'(p))
    ) u_ingress (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_run               (run),
        .i_cfg               (cfg),
        .i_link_now          (port_now[p]),
        .i_link_up           (port_live[p]),
        .i_rx_valid          (rx_valid[p]),
        .i_rx_data           (rx_data[p]),
        .i_rx_side           (rx_side[p]),
        .o_rx_ctrl_valid     (rx_ctrl_valid[p]),
        .o_rx_ctrl           (rx_ctrl[p]),
        .o_cr_due            (cr_due[p]),
        .o_cr                (cr[p]),
        .i_cr_sent           (cr_sent[p]),
        .i_peer_restart      (peer_restart[p]),
        .o_ack_valid         (ack_valid[p]),
        .o_ack               (ack[p]),
        .i_ack_ready         (ack_ready[p]),
        .o_mreq_valid        (mreq_valid[p]),
        .o_mreq              (mreq[p]),
        .i_mreq_ready        (mreq_ready[p]),
        .o_ej_q_valid        (q_valid[p]),
        .o_ej_q_done         (q_done[p]),
        .o_ej_q_meta         (q_meta[p]),
        .o_ej_q_below_reserve(q_below_reserve[p]),
        .o_ej_q_succ_ticket  (q_succ_ticket[p]),
        .o_ej_q_head_succ    (q_head_succ[p]),
        .o_ej_q_head_app     (q_head_app[p]),
        .i_ej_rd_req         (rd_req[p]),
        .i_ej_rd_vc          (rd_vc[p]),
        .o_ej_rd_grant       (rd_grant[p]),
        .o_ej_rd_valid       (rd_valid[p]),
        .o_ej_rd_meta        (rd_meta[p]),
        .o_ej_rd_data        (rd_data[p]),
        .o_evt_valid         (evt_valid[p]),
        .o_evt               (evt[p]),
        .i_evt_ready         (evt_ready[p]),
        .o_cnt               (cnt[p])
    );
  end

  brg_eject u_eject (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_run            (run),
      .i_cfg            (cfg),
      .i_q_valid        (q_valid),
      .i_q_done         (q_done),
      .i_q_meta         (q_meta),
      .i_q_below_reserve(q_below_reserve),
      .i_q_succ_ticket  (q_succ_ticket),
      .i_q_head_succ    (q_head_succ),
      .i_q_head_app     (q_head_app),
      .o_rd_req         (rd_req),
      .o_rd_vc          (rd_vc),
      .i_rd_grant       (rd_grant),
      .i_rd_valid       (rd_valid),
      .i_rd_meta        (rd_meta),
      .i_rd_data        (rd_data),
      .o_ej_tvalid      (ej_tvalid),
      .i_ej_tready      (ej_tready),
      .o_ej_tdata       (ej_tdata),
      .o_ej_tkeep       (ej_tkeep),
      .o_ej_tlast       (ej_tlast),
      .o_ej_tuser       (ej_tuser),
      .i_mres_valid     (mres_valid),
      .i_mres           (mres),
      .o_mdlv_valid     (mdlv_valid),
      .o_mdlv           (mdlv),
      .o_dlv_valid      (dlv_valid),
      .o_dlv            (dlv),
      .i_dlv_ready      (dlv_ready)
  );

  typedef struct {
    int port;
    int vc;
    int stream;
    bit msg;
    bit bad_crc;
    bit bad_nid;
    bit deliver;
    bit framing;
    bit lost;
    int nflits;
    int trunc;
    int n_sent;
    int ticket;
    bit res_known;
    match_status_e status;
    logic [HANDLE_W-1:0] handle;
    hdr_t hdr;
    logic [FLIT_W-1:0] flit[MAX_PKT_FLITS];
    bit delivered;
    longint unsigned t_head;
    longint unsigned t_tail;
    longint unsigned t_hdr_beat;
  } pkt_t;
  typedef struct {
    logic [FLIT_W-1:0] data;
    side_t side;
    int pkt;
    bit ghost;
    bit overrun;
  } tx_flit_t;

  class rx_model;
    // error reporting
    int errors = 0;
    longint unsigned now = 0;

    function automatic void fail(string msg);
      errors++;
      if (errors <= 40) begin
        $display("FAIL %s (now %0d)", msg, now);
      end
    endfunction

    // packet model

    pkt_t pk[MAX_PKTS];
    int n_pkts = 0;


    // peer egress state per port
    tx_flit_t vcq[P][NUM_VCS][$];
    ctrl_t ctrlq[P][$];
    longint unsigned ctrl_at[P][$];
    int crd_rsv[P][NUM_VCS];
    int crd_shr[P];
    bit peer_init[P];
    // peer egress: INIT applied and its sequence number; peer_init is the confirmation
    bit applied[P];
    logic [INIT_SEQ_W-1:0] applied_seq[P];
    bit peer_up[P];
    bit peer_live[P];
    bit peer_init0[P];
    // peer ingress: its own INIT and whether it waits for the INIT_ACK
    bit peer_wait[P];
    logic [INIT_SEQ_W-1:0] peer_seq[P];
    // control flits on their way from the dut's egress to the peer
    ctrl_t fly_q[P][$];
    longint unsigned fly_at[P][$];
    int fly_delay = 2;
    // the dut's INIT as the specification has it
    bit dut_wait[P];
    bit dut_sent[P];
    logic [INIT_SEQ_W-1:0] exp_seq[P];
    longint unsigned wait_since[P];
    int fresh_count[P];
    int ctrl_flits[P];
    bit ignore_init[P];
    int init_ack_delay = 30;
    int send_pct[P];
    int rr_vc[P];
    int init_count[P];
    logic [INIT_SEQ_W-1:0] last_init_seq[P];
    longint unsigned last_init_at[P];
    int open_pkt[P][NUM_DATA_VCS];
    bit dropping[P][NUM_VCS];
    bit link_cmd[P];
    bit restart_cmd[P];
    // a flit sent in the edge in which the link falls
    bit fall_valid[P];
    tx_flit_t fall_flit[P];

    // expectations
    int exp_order[P][NUM_DATA_VCS][S][$];
    ack_t exp_ack[P][$];
    longint unsigned ack_sent_at[P][$];
    int exp_mreq[P][$];
    int ticket_ctr[P];
    int ticket_pkt[P][256];
    dlv_ack_t exp_dlv[S][$];
    mdlv_t exp_mdlv[S][$];
    int exp_evt[P][16];
    int got_evt[P][16];
    int exp_cnt[P][7];
    int got_cnt[P][7];
    // ERROR events in the order they left, and a lossy event queue
    int evt_log_code[P][$];
    int evt_log_detail[P][$];
    bit evt_hold[P];
    bit evt_lossy = 1'b0;
    int max_ack_latency = 0;
    int max_hdr_latency = 0;
    int max_readable = 0;

    // knobs
    int tready_pct[S];
    bit tready_hold[S];
    int dlv_pct = 100;
    int mres_delay_max = 8;
    int cr_gate_pct = 100;
    bit check_cr_bound = 1'b1;
    // brg_e2e side of the ack flits; no random draw at 100
    int ack_ready_pct = 100;
    bit ack_hold[P];
    bit mreq_hold[P];
    // brg_mctl takes a match request in every cycle it is not held
    bit mreq_every[P];

    // header construction
    function automatic logic [FLIT_W-1:0] seal(logic [HDR_FIELDS_W-1:0] fields);
      logic [FLIT_W-1:0] f;
      f = '0;
      f[HDR_FIELDS_W-1:0] = fields;
      f[CRC_LSB+:CRC_W] = hdr_crc(fields);
      return f;
    endfunction

    function automatic logic [NID_W-1:0] nid_for_stream(int stream, logic [CLASS_W-1:0] cls);
      logic [NID_W-1:0] nid;
      nid = NID_W'($urandom);
      if (32'(^{nid, cls}) != stream) begin
        nid[0] = !nid[0];
      end
      return nid;
    endfunction

    function automatic int new_pkt(int port, int vc, int stream, bit msg, int len, bit bad_crc = 0,
                                   bit bad_nid = 0);
      int   idx;
      hdr_t h;
      idx = n_pkts++;
      h = '0;
      h.cls = CLASS_W'($urandom);
      h.src_nid = nid_for_stream(stream, h.cls);
      h.dst_nid = bad_nid ? (LOCAL_NID ^ 20'h00100) : LOCAL_NID;
      h.ordered = 1'(($urandom));
      h.opcode = msg ? OPC_MSG : OPC_DATA;
      h.ctx = CTX_W'($urandom);
      h.rank = RANK_W'($urandom);
      h.tag = $urandom;
      h.len = LEN_W'(len);
      h.pkt_id = PKT_ID_W'(idx);
      h.gen = GEN_W'($urandom);
      pk[idx].port = port;
      pk[idx].vc = vc;
      pk[idx].stream = 32'(stream_hash(h.src_nid, h.cls));
      if (pk[idx].stream != stream) begin
        fail($sformatf("stream hash model disagrees for packet %0d", idx));
      end
      pk[idx].msg = msg && (vc == VC_REQ);
      pk[idx].bad_crc = bad_crc;
      pk[idx].bad_nid = bad_nid;
      pk[idx].deliver = !bad_crc && !bad_nid;
      pk[idx].framing = 1'b0;
      pk[idx].lost = 1'b0;
      pk[idx].nflits = 1 + 32'(payload_flits(h.len));
      pk[idx].trunc = pk[idx].nflits;
      pk[idx].n_sent = 0;
      pk[idx].res_known = 1'b0;
      pk[idx].status = MST_NONE;
      pk[idx].handle = '0;
      pk[idx].delivered = 1'b0;
      pk[idx].hdr = h;
      pk[idx].flit[0] = seal(h);
      if (bad_crc) begin
        int bit_pos;
        bit_pos = CRC_LSB + $urandom % CRC_W;
        pk[idx].flit[0][bit_pos] = !pk[idx].flit[0][bit_pos];
      end
      for (int i = 1; i < pk[idx].nflits; i++) begin
        for (int w = 0; w < FLIT_W / 32; w++) begin
          pk[idx].flit[i][w*32+:32] = $urandom;
        end
      end
      return idx;
    endfunction

    // queue flits [from, to) of a packet at its port
    function automatic void push_flits(int idx, int from = 0, int to = -1, bit ghost = 0);
      tx_flit_t f;
      if (to < 0) begin
        to = pk[idx].nflits;
      end
      for (int i = from; i < to; i++) begin
        f.data = pk[idx].flit[i];
        f.side = '0;
        f.side.vc = VC_W'(pk[idx].vc);
        f.side.head = (i == 0);
        f.side.tail = (i == pk[idx].nflits - 1);
        f.pkt = idx;
        f.ghost = ghost;
        f.overrun = 1'b0;
        vcq[pk[idx].port][pk[idx].vc].push_back(f);
      end
    endfunction

    function automatic void send_pkt(int port, int vc, int stream, bit msg, int len,
                                     bit bad_crc = 0, bit bad_nid = 0);
      int idx;
      idx = new_pkt(port, vc, stream, msg, len, bad_crc, bad_nid);
      push_flits(idx);
    endfunction

    function automatic void send_ack(int port, bit bad_crc = 0, bit bad_nid = 0);
      ack_t a;
      tx_flit_t f;
      a = '0;
      a.dst_nid = bad_nid ? (LOCAL_NID ^ 20'h4) : LOCAL_NID;
      a.src_nid = NID_W'($urandom);
      a.count = 4'(1 + $urandom % ACK_PAIRS);
      for (int i = 0; i < ACK_PAIRS; i++) begin
        a.pairs[i] = 16'($urandom);
      end
      f.data = seal(a);
      if (bad_crc) begin
        int bit_pos;
        bit_pos = $urandom % HDR_FIELDS_W;
        f.data[bit_pos] = !f.data[bit_pos];
      end
      f.side = '0;
      f.side.vc = VC_ACK;
      f.side.head = 1'b1;
      f.side.tail = 1'b1;
      f.pkt = -1;
      f.ghost = 1'b0;
      f.overrun = 1'b0;
      vcq[port][VC_ACK].push_back(f);
    endfunction

    // peer egress: control flits first, then ack, then response and request per flit
    function automatic bit has_credit(int p, int vc);
      return (crd_rsv[p][vc] > 0) || (crd_shr[p] > 0);
    endfunction

    function automatic bit can_send(int p, int vc);
      if (vcq[p][vc].size() == 0) return 1'b0;
      if (vcq[p][vc][0].ghost || vcq[p][vc][0].overrun) return 1'b1;
      return peer_init[p] && has_credit(p, vc);
    endfunction

    // bookkeeping when a data flit leaves the peer
    function automatic void on_flit_sent(int p, tx_flit_t f);
      int idx;
      idx = f.pkt;
      if (f.side.vc == VC_ACK) begin
        if (f.ghost) begin
        end else if (f.overrun) begin
          exp_evt[p][ERR_OVERRUN]++;
          exp_cnt[p][3]++;
        end else if (hdr_crc(f.data[HDR_FIELDS_W-1:0]) != f.data[CRC_LSB+:CRC_W]) begin
          exp_evt[p][ERR_HDR_CRC]++;
          exp_cnt[p][1]++;
        end else if (f.data[152+:NID_W] != LOCAL_NID) begin
          exp_evt[p][ERR_DST_NID]++;
          exp_cnt[p][2]++;
        end else begin
          exp_ack[p].push_back(ack_t'(f.data[HDR_FIELDS_W-1:0]));
          ack_sent_at[p].push_back(now);
          exp_cnt[p][5]++;
        end
        return;
      end
      if (f.ghost) begin
        pk[idx].deliver = 1'b0;
        return;
      end
      if (f.overrun) begin
        exp_evt[p][ERR_OVERRUN]++;
        exp_cnt[p][3]++;
        if (open_pkt[p][f.side.vc] >= 0) begin
          int o;
          o = open_pkt[p][f.side.vc];
          pk[o].framing = 1'b1;
          pk[o].trunc = pk[o].n_sent;
          exp_evt[p][ERR_FRAMING]++;
          exp_cnt[p][4]++;
          open_pkt[p][f.side.vc] = -1;
        end
        if (f.side.head) begin
          pk[idx].deliver = 1'b0;
        end
        dropping[p][f.side.vc] = !f.side.tail;
        return;
      end
      if (f.side.head) begin
        pk[idx].t_head = now;
        // a head where a body was expected closes the open packet
        if (open_pkt[p][f.side.vc] >= 0) begin
          int o;
          o = open_pkt[p][f.side.vc];
          pk[o].framing = 1'b1;
          pk[o].trunc = pk[o].n_sent;
          exp_evt[p][ERR_FRAMING]++;
          exp_cnt[p][4]++;
          open_pkt[p][f.side.vc] = -1;
        end
        dropping[p][f.side.vc] = 1'b0;
        if (pk[idx].lost) begin
          // a head behind a close that waits for a phantom
          exp_evt[p][ERR_FRAMING]++;
          exp_cnt[p][4]++;
          dropping[p][f.side.vc] = !f.side.tail;
        end else if (pk[idx].bad_crc) begin
          exp_evt[p][ERR_HDR_CRC]++;
          exp_cnt[p][1]++;
          dropping[p][f.side.vc] = !f.side.tail;
        end else if (pk[idx].bad_nid) begin
          exp_evt[p][ERR_DST_NID]++;
          exp_cnt[p][2]++;
          dropping[p][f.side.vc] = !f.side.tail;
        end else if (pk[idx].deliver) begin
          exp_cnt[p][0]++;
          pk[idx].n_sent = 1;
          exp_order[p][pk[idx].vc][pk[idx].stream].push_back(idx);
          if (pk[idx].msg) begin
            exp_mreq[p].push_back(idx);
          end
          if (!f.side.tail) begin
            open_pkt[p][f.side.vc] = idx;
          end
        end
      end else if (open_pkt[p][f.side.vc] == idx) begin
        pk[idx].n_sent++;
      end else if (open_pkt[p][f.side.vc] < 0) begin
        // a body with no packet open: one event, then the rest is dropped
        if (!dropping[p][f.side.vc]) begin
          exp_evt[p][ERR_FRAMING]++;
          exp_cnt[p][4]++;
        end
        dropping[p][f.side.vc] = !f.side.tail;
      end
      if (f.side.tail) begin
        pk[idx].t_tail = now;
        if (open_pkt[p][f.side.vc] == idx) begin
          open_pkt[p][f.side.vc] = -1;
        end
      end
    endfunction

    // a lost tail: the open packets of a port are closed as framing errors
    function automatic void close_open(int p);
      for (int v = 0; v < NUM_VCS; v++) dropping[p][v] = 1'b0;
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        if (open_pkt[p][v] >= 0) begin
          int o;
          o = open_pkt[p][v];
          pk[o].framing = 1'b1;
          pk[o].trunc = pk[o].n_sent;
          exp_evt[p][ERR_FRAMING]++;
          exp_cnt[p][4]++;
          open_pkt[p][v] = -1;
        end
      end
    endfunction

    // the peer drops what it has not sent, as an egress does on link down or restart
    function automatic void peer_flush(int p);
      for (int v = 0; v < NUM_VCS; v++) begin
        foreach (vcq[p][v][i]) begin
          if (vcq[p][v][i].pkt >= 0 && vcq[p][v][i].side.head) begin
            pk[vcq[p][v][i].pkt].deliver = 1'b0;
          end
        end
        vcq[p][v].delete();
        crd_rsv[p][v] = 0;
      end
      crd_shr[p]   = 0;
      peer_init[p] = 1'b0;
      applied[p]   = 1'b0;
      ctrlq[p].delete();
      ctrl_at[p].delete();
      fly_q[p].delete();
      fly_at[p].delete();
    endfunction

    function automatic logic [INIT_SEQ_W-1:0] next_seq(logic [INIT_SEQ_W-1:0] q);
      return (q == '1) ? INIT_SEQ_W'(1) : q + 1'b1;
    endfunction

    // the dut (re)starts INIT with sequence 0: reset, link-up
    function automatic void dut_start(int p);
      dut_wait[p] = 1'b1;
      dut_sent[p] = 1'b0;
      exp_seq[p] = '0;
      wait_since[p] = now;
    endfunction

    // the peer's ingress starts over and asks for an INIT with sequence 0
    function automatic void peer_start(int p, int delay = 1);
      ctrl_t c;
      peer_wait[p] = 1'b1;
      peer_seq[p]  = '0;
      if (!peer_init0[p]) return;
      c = '0;
      c.init = 1'b1;
      c.init_seq = '0;
      ctrlq[p].push_back(c);
      ctrl_at[p].push_back(now + longint'(delay));
    endfunction

    // a control flit of the dut reaches the peer's egress and ingress
    function automatic void peer_receive(int p, ctrl_t c);
      if (c.init) begin
        if (!ignore_init[p]) begin
          ctrl_t a;
          if (!(applied[p] && !peer_init[p] && c.init_seq != '0 && c.init_seq == applied_seq[p]))
          begin
            for (int v = 0; v < NUM_VCS; v++) crd_rsv[p][v] = 32'(c.ret_rsv[v]);
            crd_shr[p] = 32'(c.ret_shared);
            applied[p] = 1'b1;
            applied_seq[p] = c.init_seq;
            peer_init[p] = 1'b0;
          end
          a = '0;
          a.init_ack = 1'b1;
          a.init_ack_seq = c.init_seq;
          // sequence 0: the peer's ingress sends a fresh INIT unless it waits
          if (c.init_seq == '0 && !peer_wait[p]) begin
            peer_wait[p] = 1'b1;
            peer_seq[p] = next_seq(peer_seq[p]);
            a.init = 1'b1;
            a.init_seq = peer_seq[p];
          end
          ctrlq[p].push_back(a);
          ctrl_at[p].push_back(now + longint'(init_ack_delay));
        end
      end else if (applied[p]) begin
        for (int v = 0; v < NUM_VCS; v++) crd_rsv[p][v] += 32'(c.ret_rsv[v]);
        crd_shr[p] += 32'(c.ret_shared);
        peer_init[p] = 1'b1;
      end
      if (c.init_ack && peer_wait[p] && c.init_ack_seq == peer_seq[p]) peer_wait[p] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (crd_rsv[p][v] > RSV)
          fail($sformatf("port %0d VC %0d reserved credits %0d above %0d", p, v, crd_rsv[p][v], RSV
               ));
      end
      if (crd_shr[p] > SHR)
        fail($sformatf("port %0d shared credits %0d above %0d", p, crd_shr[p], SHR));
    endfunction

    // a control flit of the peer reaches the dut
    function automatic void dut_receive(int p, ctrl_t c);
      if (c.init_ack && dut_wait[p] && dut_sent[p] && c.init_ack_seq == exp_seq[p]) begin
        dut_wait[p] = 1'b0;
      end
      if (c.init && c.init_seq == '0 && !dut_wait[p]) begin
        // a restart of a running port: the open packets close and a fresh INIT follows
        dut_wait[p] = 1'b1;
        dut_sent[p] = 1'b0;
        exp_seq[p] = next_seq(exp_seq[p]);
        wait_since[p] = now;
        fresh_count[p]++;
        close_open(p);
      end
    endfunction

    // the block was reset: nothing it held is delivered any more
    function automatic void reset_model();
      for (int i = 0; i < n_pkts; i++) begin
        if (!pk[i].delivered) pk[i].deliver = 1'b0;
      end
      for (int p = 0; p < P; p++) begin
        peer_flush(p);
        dut_start(p);
        peer_live[p] = 1'b0;
        for (int v = 0; v < NUM_VCS; v++) dropping[p][v] = 1'b0;
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          open_pkt[p][v] = -1;
          for (int st = 0; st < S; st++) exp_order[p][v][st].delete();
        end
        exp_ack[p].delete();
        ack_sent_at[p].delete();
        exp_mreq[p].delete();
        ticket_ctr[p] = 0;
        for (int c = 0; c < 16; c++) begin
          exp_evt[p][c] = 0;
          got_evt[p][c] = 0;
        end
        for (int c = 0; c < 7; c++) begin
          exp_cnt[p][c] = 0;
          got_cnt[p][c] = 0;
        end
        evt_log_code[p].delete();
        evt_log_detail[p].delete();
      end
      for (int st = 0; st < S; st++) begin
        exp_dlv[st].delete();
        exp_mdlv[st].delete();
      end
    endfunction

    function automatic bit sender_idle();
      for (int p = 0; p < P; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (vcq[p][v].size() != 0) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function automatic int undelivered();
      int n;
      n = 0;
      for (int i = 0; i < n_pkts; i++) begin
        if (pk[i].deliver && !pk[i].delivered && pk[i].n_sent > 0) n++;
      end
      return n;
    endfunction

    function automatic void final_checks(logic [P-1:0] link_up, bit credits = 1);
      for (int p = 0; p < P; p++) begin
        if (credits && peer_init[p] && link_up[p]) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (crd_rsv[p][v] != RSV)
              fail($sformatf(
                   "port %0d VC %0d: %0d reserved credits at the end, expected %0d",
                   p,
                   v,
                   crd_rsv[p][v],
                   RSV
                   ));
          end
          if (crd_shr[p] != SHR)
            fail($sformatf(
                 "port %0d: %0d shared credits at the end, expected %0d", p, crd_shr[p], SHR));
        end
        if (exp_ack[p].size() != 0)
          fail($sformatf("port %0d: %0d ack flits not seen", p, exp_ack[p].size()));
        if (exp_mreq[p].size() != 0)
          fail($sformatf("port %0d: %0d match requests not seen", p, exp_mreq[p].size()));
        // a lossy queue: each code arrives at most as often as caused, and every
        // event caused and not seen is counted once as lost
        if (evt_lossy) begin
          int caused;
          int seen;
          caused = 0;
          seen   = 0;
          for (int c = 0; c < 16; c++) begin
            if (got_evt[p][c] > exp_evt[p][c])
              fail($sformatf(
                   "port %0d: %0d events of code %0d, at most %0d caused",
                   p,
                   got_evt[p][c],
                   c,
                   exp_evt[p][c]
                   ));
            caused += exp_evt[p][c];
            seen += got_evt[p][c];
          end
          exp_cnt[p][6] = caused - seen;
        end else begin
          for (int c = 0; c < 16; c++) begin
            if (exp_evt[p][c] != got_evt[p][c])
              fail($sformatf(
                   "port %0d: %0d events of code %0d, expected %0d",
                   p,
                   got_evt[p][c],
                   c,
                   exp_evt[p][c]
                   ));
          end
        end
        for (int c = 0; c < 7; c++) begin
          if (exp_cnt[p][c] != got_cnt[p][c])
            fail($sformatf(
                 "port %0d: counter %0d is %0d, expected %0d", p, c, got_cnt[p][c], exp_cnt[p][c]));
        end
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          for (int s = 0; s < S; s++) begin
            if (exp_order[p][v][s].size() != 0)
              fail($sformatf(
                   "port %0d VC %0d stream %0d: %0d packets outstanding",
                   p,
                   v,
                   s,
                   exp_order[p][v][s].size()
                   ));
          end
        end
      end
      begin
        int sum[16];
        for (int c = 0; c < 16; c++) begin
          sum[c] = 0;
          for (int p = 0; p < P; p++) sum[c] += got_evt[p][c];
        end
        $display("events seen: hdr_crc %0d dst_nid %0d overrun %0d framing %0d", sum[ERR_HDR_CRC],
                 sum[ERR_DST_NID], sum[ERR_OVERRUN], sum[ERR_FRAMING]);
      end
      for (int s = 0; s < S; s++) begin
        if (exp_dlv[s].size() != 0)
          fail($sformatf("stream %0d: %0d delivery records missing", s, exp_dlv[s].size()));
        if (exp_mdlv[s].size() != 0)
          fail($sformatf("stream %0d: %0d match deliveries missing", s, exp_mdlv[s].size()));
      end
    endfunction

  endclass

  rx_model m = new();

  always @(posedge clk) cycle <= cycle + 1;

  // the model reads the cycle count that the posedge processes see
  always @(negedge clk) m.now = cycle;

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      // control flits from the dut's egress
      if (rst_n && ctrl_issue[p]) begin
        ctrl_t c;
        c = '0;
        if (cr_due[p]) begin
          c.init = cr[p].init;
          c.init_seq = cr[p].init_seq;
          c.ret_rsv = cr[p].ret_rsv;
          c.ret_shared = cr[p].ret_shared;
        end
        c.init_ack = ack_owed[p];
        c.init_ack_seq = ack_owed[p] ? ack_seq[p] : '0;
        m.ctrl_flits[p]++;
        // the dut needs some cycles to see a restart; check after them
        if (m.dut_wait[p] && cycle > m.wait_since[p] + 8 && !c.init)
          m.fail($sformatf("port %0d: control flit without INIT while INIT is pending", p));
        if (cr_sent[p] && cr[p].init) begin
          m.init_count[p]++;
          m.last_init_seq[p] = cr[p].init_seq;
          m.last_init_at[p]  = cycle;
          if (!m.dut_wait[p] && cycle > m.wait_since[p] + 8)
            m.fail($sformatf("port %0d: INIT %0d sent after its INIT_ACK", p, cr[p].init_seq));
          else if (cr[p].init_seq != m.exp_seq[p] && cycle > m.wait_since[p] + 8)
            m.fail($sformatf(
                   "port %0d: INIT sequence %0d, expected %0d", p, cr[p].init_seq, m.exp_seq[p]));
          m.dut_sent[p] = 1'b1;
        end
        m.fly_q[p].push_back(c);
        m.fly_at[p].push_back(cycle + longint'(m.fly_delay));
      end
      while (m.fly_q[p].size() != 0 && m.fly_at[p][0] <= cycle) begin
        ctrl_t c;
        c = m.fly_q[p].pop_front();
        void'(m.fly_at[p].pop_front());
        if (m.peer_up[p]) m.peer_receive(p, c);
      end

      // own egress: INIT_ACK owed and peer restart, two cycles after o_rx_ctrl
      rx_init_d1[p] <= rx_ctrl_valid[p] && rx_ctrl[p].init;
      rx_seq_d1[p] <= rx_ctrl[p].init_seq;
      peer_restart[p] <= rst_n && link_up[p] && rx_init_d1[p] && rx_seq_d1[p] == '0;
      if (!rst_n || !link_up[p]) begin
        ack_owed[p] <= 1'b0;
      end else if (rx_init_d1[p]) begin
        ack_owed[p] <= 1'b1;
        ack_seq[p]  <= rx_seq_d1[p];
      end else if (ctrl_issue[p]) begin
        ack_owed[p] <= 1'b0;
      end

      // next flit on the link
      rx_valid[p] <= 1'b0;
      rx_side[p]  <= '0;
      if (!rst_n) begin
        link_up[p] <= m.link_cmd[p];
      end else if (m.link_cmd[p] != link_up[p]) begin
        if (!m.link_cmd[p]) begin
          if (m.fall_valid[p]) begin
            rx_valid[p] <= 1'b1;
            rx_data[p] <= m.fall_flit[p].data;
            rx_side[p] <= m.fall_flit[p].side;
            m.fall_valid[p] = 1'b0;
          end
          m.peer_flush(p);
          m.close_open(p);
          m.peer_live[p] = 1'b0;
        end
        m.dut_start(p);
        link_up[p] <= m.link_cmd[p];
      end else if (m.restart_cmd[p]) begin
        // the peer is reset: its egress forgets the INIT, its ingress sends INIT 0
        m.restart_cmd[p] = 1'b0;
        m.peer_flush(p);
        m.peer_start(p, 0);
      end else if (!m.peer_up[p]) begin
        if (m.peer_live[p]) m.peer_flush(p);
        m.peer_live[p] = 1'b0;
      end else if (link_up[p]) begin
        if (run && !m.peer_live[p]) begin
          m.peer_live[p] = 1'b1;
          m.peer_start(p);
        end
        if (m.ctrlq[p].size() != 0 && m.ctrl_at[p][0] <= cycle) begin
          ctrl_t c;
          c = m.ctrlq[p].pop_front();
          void'(m.ctrl_at[p].pop_front());
          rx_valid[p] <= 1'b1;
          rx_data[p]  <= FLIT_W'(c);
          rx_side[p]  <= '{ctrl: 1'b1, vc: '0, head: 1'b0, tail: 1'b0, pool: 1'b0};
          m.dut_receive(p, c);
        end else if (($urandom % 100) < m.send_pct[p]) begin
          int vc;
          vc = -1;
          if (m.can_send(p, VC_ACK)) begin
            vc = VC_ACK;
          end else begin
            for (int k = 0; k < NUM_DATA_VCS; k++) begin
              int v;
              v = (m.rr_vc[p] + 1 + k) % NUM_DATA_VCS;
              if (vc < 0 && m.can_send(p, v)) begin
                vc = v;
              end
            end
            if (vc >= 0) m.rr_vc[p] = vc;
          end
          if (vc >= 0) begin
            tx_flit_t f;
            f = m.vcq[p][vc].pop_front();
            if (f.overrun) begin
              f.side.pool = POOL_SHARED;
            end else if (!f.ghost) begin
              if (m.crd_rsv[p][vc] > 0) begin
                m.crd_rsv[p][vc]--;
                f.side.pool = POOL_RESERVED;
              end else begin
                m.crd_shr[p]--;
                f.side.pool = POOL_SHARED;
              end
            end
            rx_valid[p] <= 1'b1;
            rx_data[p]  <= f.data;
            rx_side[p]  <= f.side;
            if (trace)
              $display(
                  "%0d: port %0d sends pkt %0d vc %0d head %0d tail %0d pool %0d ghost %0d overrun %0d",
                  cycle,
                  p,
                  f.pkt,
                  f.side.vc,
                  f.side.head,
                  f.side.tail,
                  f.side.pool,
                  f.ghost,
                  f.overrun
              );
            m.on_flit_sent(p, f);
          end
        end
      end
    end
  end

  // credit return bound: a return shown on o_cr must be due within 8 cycles of the
  // read that freed it, which is at most 7 cycles after it first shows
  int cr_age[P];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      int total;
      total = 0;
      for (int v = 0; v < NUM_VCS; v++) total += 32'(cr[p].ret_rsv[v]);
      total += 32'(cr[p].ret_shared);
      if (!rst_n || !run || cr[p].init || total == 0 || cr_sent[p]) begin
        cr_age[p] <= 0;
      end else begin
        if (m.check_cr_bound && !cr_due[p] && link_up[p]) begin
          if (total >= CREDIT_RETURN_PENDING)
            m.fail($sformatf("port %0d: %0d returns pending but no control flit due", p, total));
          if (cr_age[p] >= CREDIT_RETURN_CYCLES - 1)
            m.fail(
                $sformatf(
                "port %0d: return pending %0d cycles without a control flit due", p, cr_age[p] + 1
                ));
        end
        cr_age[p] <= cr_age[p] + 1;
      end
    end
  end

  // match requests and results
  mres_t mres_q[$];
  longint unsigned mres_at[$];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && mreq_valid[p] && mreq_ready[p]) begin
        if (m.exp_mreq[p].size() == 0) begin
          m.fail($sformatf("port %0d: unexpected match request ticket %0d", p, mreq[p].ticket));
        end else begin
          int idx;
          mres_t r;
          idx = m.exp_mreq[p].pop_front();
          if (mreq[p].ctx != m.pk[idx].hdr.ctx || mreq[p].rank != m.pk[idx].hdr.rank ||
              mreq[p].tag != m.pk[idx].hdr.tag || 32'(mreq[p].port) != p ||
              32'(mreq[p].ticket) != m.ticket_ctr[p])
            m.fail($sformatf(
                   "port %0d: match request for packet %0d has wrong fields (ticket %0d, expected %0d)",
                   p,
                   idx,
                   mreq[p].ticket,
                   m.ticket_ctr[p] % 256
                   ));
          m.pk[idx].ticket = m.ticket_ctr[p];
          m.ticket_ctr[p] = (m.ticket_ctr[p] + 1) % 256;
          r.port = PORT_W'(p);
          r.ticket = mreq[p].ticket;
          r.status = match_status_e'(1 + $urandom % 4);
          r.handle = $urandom;
          m.pk[idx].status = r.status;
          m.pk[idx].handle = r.handle;
          m.pk[idx].res_known = 1'b1;
          mres_q.push_back(r);
          mres_at.push_back(cycle + longint'($urandom % (m.mres_delay_max + 1)));
        end
      end
      mreq_ready[p] <= !m.mreq_hold[p] && (m.mreq_every[p] || ($urandom % 4) != 0);
    end
    mres_valid <= 1'b0;
    if (mres_q.size() != 0 && mres_at[0] <= cycle) begin
      mres_valid <= 1'b1;
      mres <= mres_q.pop_front();
      void'(mres_at.pop_front());
    end
  end

  // ack flits for brg_e2e
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && ack_valid[p] && ack_ready[p]) begin
        if (m.exp_ack[p].size() == 0) begin
          m.fail($sformatf("port %0d: unexpected ack flit", p));
        end else begin
          ack_t e;
          longint unsigned t;
          e = m.exp_ack[p].pop_front();
          t = m.ack_sent_at[p].pop_front();
          if (ack[p] != e) m.fail($sformatf("port %0d: ack flit differs", p));
          if (int'(cycle - t) > m.max_ack_latency) m.max_ack_latency = int'(cycle - t);
          if (trace) $display("ack on port %0d sent at %0d taken at %0d", p, t, cycle);
        end
      end
      ack_ready[p] <= !m.ack_hold[p] && (m.ack_ready_pct >= 100 || ($urandom % 100) < m.ack_ready_pct);
    end
  end

  // events and counters
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && evt_valid[p] && evt_ready[p]) begin
        evt_error_t b;
        b = evt_error_t'(evt[p].body);
        if (evt[p].kind != EVT_ERROR)
          m.fail($sformatf("port %0d: event of type %0d", p, evt[p].kind));
        if (32'(b.source) != p) m.fail($sformatf("port %0d: event source %0d", p, b.source));
        m.got_evt[p][b.code]++;
        m.evt_log_code[p].push_back(32'(b.code));
        m.evt_log_detail[p].push_back(32'(b.detail));
      end
      evt_ready[p] <= !m.evt_hold[p];
      if (rst_n) begin
        m.got_cnt[p][0] += 32'(cnt[p].rx_pkt);
        m.got_cnt[p][1] += 32'(cnt[p].crc_err);
        m.got_cnt[p][2] += 32'(cnt[p].nid_err);
        m.got_cnt[p][3] += 32'(cnt[p].overrun);
        m.got_cnt[p][4] += 32'(cnt[p].framing);
        m.got_cnt[p][5] += 32'(cnt[p].rx_ack);
        m.got_cnt[p][6] += 32'(cnt[p].evt_lost);
      end
    end
  end

  // host streams
  int cur_pkt[S];
  int cur_beat[S];
  longint unsigned beats_out[S];
  longint unsigned idle_gaps[S];

  always @(posedge clk) begin
    for (int s = 0; s < S; s++) begin
      if (rst_n && ej_tvalid[s] && ej_tready[s]) begin
        beats_out[s]++;
        if (cur_pkt[s] < 0) begin
          eject_hdr_t h;
          int idx;
          h = eject_hdr_t'(ej_tdata[s]);
          idx = 32'(h.hdr.pkt_id);
          cur_pkt[s] = idx;
          cur_beat[s] = 0;
          m.pk[idx].t_hdr_beat = cycle;
          if (idx >= m.n_pkts || !m.pk[idx].deliver || m.pk[idx].delivered) begin
            m.fail($sformatf("stream %0d: header beat of packet %0d that is not expected", s, idx));
          end else begin
            int o;
            if (m.pk[idx].stream != s)
              m.fail($sformatf("packet %0d on stream %0d, expected %0d", idx, s, m.pk[idx].stream));
            if (m.exp_order[m.pk[idx].port][m.pk[idx].vc][s].size() == 0) begin
              m.fail($sformatf("packet %0d: no packet expected from its queue", idx));
            end else begin
              o = m.exp_order[m.pk[idx].port][m.pk[idx].vc][s].pop_front();
              if (o != idx)
                m.fail($sformatf(
                       "stream %0d: packet %0d delivered ahead of %0d from port %0d VC %0d",
                       s,
                       idx,
                       o,
                       m.pk[idx].port,
                       m.pk[idx].vc
                       ));
            end
            if (h.hdr != m.pk[idx].hdr) m.fail($sformatf("packet %0d: header fields differ", idx));
            if (h.rsvd != '0)
              m.fail($sformatf("packet %0d: reserved bits of the header beat set", idx));
            if (m.pk[idx].msg) begin
              if (!m.pk[idx].res_known)
                m.fail($sformatf("packet %0d: delivered before its match result", idx));
              if (h.status != m.pk[idx].status || h.handle != m.pk[idx].handle)
                m.fail($sformatf(
                       "packet %0d: status %0d handle %h, expected %0d %h",
                       idx,
                       h.status,
                       h.handle,
                       m.pk[idx].status,
                       m.pk[idx].handle
                       ));
            end else if (h.status != MST_NONE || h.handle != '0) begin
              m.fail($sformatf(
                     "packet %0d: status %0d on a packet that is not matched", idx, h.status));
            end
            if (ej_tkeep[s] != '1)
              m.fail($sformatf("packet %0d: header beat tkeep %h", idx, ej_tkeep[s]));
          end
        end else begin
          int idx;
          idx = cur_pkt[s];
          if (cur_beat[s] < MAX_PKT_FLITS && ej_tdata[s] != m.pk[idx].flit[cur_beat[s]])
            m.fail($sformatf("packet %0d: payload beat %0d differs", idx, cur_beat[s]));
          if (!ej_tlast[s] || m.pk[idx].framing) begin
            if (ej_tkeep[s] != '1)
              m.fail($sformatf("packet %0d: beat %0d tkeep %h", idx, cur_beat[s], ej_tkeep[s]));
          end else begin
            logic [KEEP_W-1:0] k;
            k = '1;
            if (m.pk[idx].hdr.len % 64 != 0) k = (KEEP_W'(1) << (m.pk[idx].hdr.len % 64)) - 1;
            if (ej_tkeep[s] != k)
              m.fail($sformatf("packet %0d: last beat tkeep %h, expected %h", idx, ej_tkeep[s], k));
          end
        end
        if (cur_pkt[s] >= 0) begin
          int idx;
          idx = cur_pkt[s];
          if (ej_tlast[s]) begin
            if (cur_beat[s] + 1 != m.pk[idx].trunc)
              m.fail($sformatf(
                     "packet %0d: %0d beats, expected %0d", idx, cur_beat[s] + 1, m.pk[idx].trunc));
            if (ej_tuser[s] != m.pk[idx].framing)
              m.fail($sformatf(
                     "packet %0d: tuser %0d, framing %0d", idx, ej_tuser[s], m.pk[idx].framing));
            if (!m.pk[idx].framing)
              m.exp_dlv[s].push_back('{src_nid: m.pk[idx].hdr.src_nid,
                                     pkt_id: m.pk[idx].hdr.pkt_id, gen: m.pk[idx].hdr.gen});
            if (m.pk[idx].msg)
              m.exp_mdlv[s].push_back('{ctx: m.pk[idx].hdr.ctx, status: m.pk[idx].status});
            m.pk[idx].delivered = 1'b1;
            cur_pkt[s] = -1;
          end else begin
            if (ej_tuser[s]) m.fail($sformatf("packet %0d: tuser before the last beat", idx));
            if (cur_beat[s] + 1 >= m.pk[idx].trunc)
              m.fail($sformatf("packet %0d: no tlast after %0d beats", idx, cur_beat[s] + 1));
            cur_beat[s]++;
          end
        end
      end
      if (rst_n && mdlv_valid[s]) begin
        if (m.exp_mdlv[s].size() == 0)
          m.fail($sformatf("stream %0d: unexpected match delivery", s));
        else if (mdlv[s] != m.exp_mdlv[s].pop_front())
          m.fail($sformatf("stream %0d: match delivery differs", s));
      end
      if (rst_n && dlv_valid[s] && dlv_ready[s]) begin
        if (m.exp_dlv[s].size() == 0)
          m.fail($sformatf("stream %0d: unexpected delivery record", s));
        else if (dlv[s] != m.exp_dlv[s].pop_front())
          m.fail($sformatf("stream %0d: delivery record differs", s));
      end
      ej_tready[s] <= !m.tready_hold[s] && (($urandom % 100) < m.tready_pct[s]);
      dlv_ready[s] <= ($urandom % 100) < m.dlv_pct;
    end
  end

  // optional trace of the host side and the read ports
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0d: tv %b tr %b tl %b | rq0 %b g0 %b rq1 %b g1 %b rq2 %b g2 %b | qv0 %b qv1 %b qv2 %b | ack %b",
          cycle, ej_tvalid, ej_tready, ej_tlast, rd_req[0], rd_grant[0], rd_req[1], rd_grant[1],
          rd_req[2], rd_grant[2], q_valid[0], q_valid[1], q_valid[2], ack_valid);
    end
  end

  // random knobs of the credit return
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      cr_gate[p] <= ($urandom % 100) < m.cr_gate_pct;
    end
  end

  // helpers for tests
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_init(int p);
    int guard;
    guard = 0;
    while (!m.peer_init[p] && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (!m.peer_init[p]) m.fail($sformatf("port %0d: INIT handshake did not finish", p));
  endtask



  task automatic drain(int limit = 20000);
    int guard;
    guard = 0;
    while ((!m.sender_idle() || m.undelivered() != 0) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(100);
    if (!m.sender_idle()) m.fail("peer still holds flits it could not send");
    if (m.undelivered() != 0) m.fail($sformatf("%0d packets not delivered", m.undelivered()));
  endtask


  task automatic start(bit all_links = 1);
    for (int p = 0; p < P; p++) begin
      m.link_cmd[p] = all_links;
    end
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    run = 1'b1;
    if (all_links) begin
      for (int p = 0; p < P; p++) wait_init(p);
    end
  endtask

  `include "tb_brg_rx_rate.svh"
  `include "tb_brg_rx_tests.svh"
  `include "tests_cov.svh"
  `include "tests_ack.svh"
  `include "tests_mutants.svh"
  `include "tests_err_detail.svh"
  `include "tests_rx_fall.svh"

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.local_nid = LOCAL_NID;
    rst_n = 1'b0;
    run = 1'b0;
    for (int p = 0; p < P; p++) begin
      m.link_cmd[p] = 1'b0;
      m.restart_cmd[p] = 1'b0;
      m.fall_valid[p] = 1'b0;
      m.send_pct[p] = 100;
      m.ignore_init[p] = 1'b0;
      m.peer_init[p] = 1'b0;
      m.applied[p] = 1'b0;
      m.peer_up[p] = 1'b1;
      m.peer_live[p] = 1'b0;
      m.peer_init0[p] = 1'b1;
      m.peer_wait[p] = 1'b0;
      m.peer_seq[p] = '0;
      m.dut_wait[p] = 1'b1;
      m.dut_sent[p] = 1'b0;
      m.exp_seq[p] = '0;
      m.wait_since[p] = 0;
      m.fresh_count[p] = 0;
      m.ctrl_flits[p] = 0;
      m.rr_vc[p] = 0;
      m.ticket_ctr[p] = 0;
      for (int v = 0; v < NUM_DATA_VCS; v++) m.open_pkt[p][v] = -1;
      for (int v = 0; v < NUM_VCS; v++) m.crd_rsv[p][v] = 0;
      m.crd_shr[p] = 0;
      for (int c = 0; c < 16; c++) begin
        m.exp_evt[p][c] = 0;
        m.got_evt[p][c] = 0;
      end
      for (int c = 0; c < 7; c++) begin
        m.exp_cnt[p][c] = 0;
        m.got_cnt[p][c] = 0;
      end
      m.evt_hold[p] = 1'b0;
    end
    for (int s = 0; s < S; s++) begin
      m.tready_pct[s] = 100;
      m.tready_hold[s] = 1'b0;
      cur_pkt[s] = -1;
      beats_out[s] = 0;
    end
    run_test(test);
    if (m.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors in test %s", m.errors, test);
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL time-out");
    $finish;
  end

endmodule
