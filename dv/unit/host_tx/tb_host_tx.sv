module tb_host_tx;

  import brg_pkg::*;

  localparam int NP = NUM_PORTS;
  localparam int NS = NUM_STREAMS;
  localparam int LAT_UNORDERED = 8;
  localparam int LAT_ORDERED = 10;
  localparam int ROOM_GRANTS = 8;  // selects of other heads before one goes without room

  // packets
  class packet;
    int                  num;
    int                  stream;
    cmd_t                cmd;
    int                  nbeats;  // beats the host sends
    bit     [FLIT_W-1:0] beats                                            [];
    bit                  good;
    bit                  bad_opcode;
    bit                  mismatch;
    int                  order;  // first-beat order: cycle * 2 + stream
    longint              first_cycle;
    int                  seen_egress;
    int                  seen_take;
    int                  seen_drop_evt;
    int                  seen_len_evt;
    int                  seen_bad_evt;
    int                  id;
    int                  gen;
    int                  port;
    bit                  sent_header;
    longint              hdr_cycle;
    bit                  abandoned;  // in flight when the block was reset
    longint              decide_cycle = -1;
    int                  drop_code;
    int                  sel_vc = -1;  // class map bit at its last select
    int                  out_vc = -1;
    longint              sel_cycle = -1;
    int                  n_sel;
    int                  ack_wait;  // cycles from its take to its ack, with ack_spread set
    int                  sel_mark;  // selects of any head before its first beat
  endclass

  int sel_total;  // selects of any head, reselects included

  packet pkts[$];
  packet by_cookie[int];
  int host_q[NS][$];  // packet numbers per stream, in offer order

  // dut
  logic clk;
  logic rst_n;
  logic run;
  cfg_t cfg;
  logic [NS-1:0] inj_tvalid;
  logic [NS-1:0] inj_tready;
  logic [NS-1:0][FLIT_W-1:0] inj_tdata;
  logic [NS-1:0][KEEP_W-1:0] inj_tkeep;
  logic [NS-1:0] inj_tlast;
  logic [NS-1:0][CMD_W-1:0] inj_tuser;
  logic [NS-1:0][NUM_CLASSES-1:0] inj_room;
  logic id_valid;
  logic [PKT_ID_W-1:0] id;
  logic [GEN_W-1:0] id_gen;
  logic id_take;
  trk_rec_t id_rec;
  logic flow_lk_valid;
  logic [FLOW_W-1:0] flow_lk_flow;
  logic flow_lk_res_valid;
  logic [PORT_W-1:0] flow_lk_port;
  logic flow_lk_busy;
  logic flow_lk_frozen;
  logic flow_upd_valid;
  logic [FLOW_W-1:0] flow_upd_flow;
  logic [PORT_W-1:0] flow_upd_port;
  logic flow_upd_send;
  logic flow_upd_freeze;
  logic flow_dec_valid;
  logic [FLOW_W-1:0] flow_dec_flow;
  logic [CLASS_W-1:0] flow_dec_cls;
  logic class_wr_valid;
  logic [NUM_CLASSES-1:0] class_wr_map;
  logic class_wr_done;
  logic [NUM_CLASSES-1:0] class_wr_refused;
  logic [NUM_CLASSES-1:0] class_map;
  logic [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count;
  logic adapt_req_valid;
  logic [VC_W-1:0] adapt_req_vc;
  logic [6:0] adapt_req_flits;
  logic adapt_valid;
  logic [PORT_W-1:0] adapt_port;
  logic [NP-1:0] port_down;
  logic [NP-1:0][NUM_DATA_VCS-1:0][7:0] egr_room;
  logic [NP-1:0][7:0] egr_rsp_spare;
  logic [NP-1:0] egr_alloc_valid;
  logic [NP-1:0][VC_W-1:0] egr_alloc_vc;
  logic [NP-1:0][6:0] egr_alloc_flits;
  logic [NP-1:0] egr_wr_valid;
  logic [NP-1:0][FLIT_W-1:0] egr_wr_data;
  side_t [NP-1:0] egr_wr_side;
  logic evt_valid;
  evt_t evt;
  logic evt_ready;

  brg_host_tx u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_run            (run),
      .i_cfg            (cfg),
      .i_class_wr_valid  (class_wr_valid),
      .i_class_wr_map    (class_wr_map),
      .o_class_wr_done   (class_wr_done),
      .o_class_wr_refused(class_wr_refused),
      .o_class_map       (class_map),
      .o_ord_count       (ord_count),
      .i_inj_tvalid     (inj_tvalid),
      .o_inj_tready     (inj_tready),
      .i_inj_tdata      (inj_tdata),
      .i_inj_tkeep      (inj_tkeep),
      .i_inj_tlast      (inj_tlast),
      .i_inj_tuser      (inj_tuser),
      .o_inj_room       (inj_room),
      .i_id_valid       (id_valid),
      .i_id             (id),
      .i_id_gen         (id_gen),
      .o_id_take        (id_take),
      .o_id_rec         (id_rec),
      .o_flow_lk_valid  (flow_lk_valid),
      .o_flow_lk_flow   (flow_lk_flow),
      .i_flow_lk_valid  (flow_lk_res_valid),
      .i_flow_lk_port   (flow_lk_port),
      .i_flow_lk_busy   (flow_lk_busy),
      .i_flow_lk_frozen (flow_lk_frozen),
      .i_flow_dec_valid (flow_dec_valid),
      .i_flow_dec_flow  (flow_dec_flow),
      .i_flow_dec_cls   (flow_dec_cls),
      .o_flow_upd_valid (flow_upd_valid),
      .o_flow_upd_flow  (flow_upd_flow),
      .o_flow_upd_port  (flow_upd_port),
      .o_flow_upd_send  (flow_upd_send),
      .o_flow_upd_freeze(flow_upd_freeze),
      .o_adapt_req_valid(adapt_req_valid),
      .o_adapt_req_vc   (adapt_req_vc),
      .o_adapt_req_flits(adapt_req_flits),
      .i_adapt_valid    (adapt_valid),
      .i_adapt_port     (adapt_port),
      .i_port_down      (port_down),
      .i_egr_room       (egr_room),
      .i_egr_rsp_spare  (egr_rsp_spare),
      .o_egr_alloc_valid(egr_alloc_valid),
      .o_egr_alloc_vc   (egr_alloc_vc),
      .o_egr_alloc_flits(egr_alloc_flits),
      .o_egr_wr_valid   (egr_wr_valid),
      .o_egr_wr_data    (egr_wr_data),
      .o_egr_wr_side    (egr_wr_side),
      .o_evt_valid      (evt_valid),
      .o_evt            (evt),
      .i_evt_ready      (evt_ready)
  );

  // test knobs
  string test_name;
  int seed;
  int errors = 0;
  longint cyc = 0;
  int n_pkts = 400;
  int p_gap = 30;  // percent chance of an idle cycle between beats
  int p_id = 95;  // percent of cycles with an id offered
  int p_evt_ready = 80;
  int p_drain = 60;  // percent chance per port per cycle that a flit leaves egress
  int room_cap = 160;
  int p_ordered = 40;
  int p_bad = 3;
  int p_mismatch = 8;
  int p_ack = 20;
  int ack_delay = 0;  // cycles from a flow update to the earliest ack of its packet
  int ack_spread = 0;  // when set, an ordered packet is acked ack_delay plus up to this after take
  int p_timeout = 0;  // per mille
  int p_resume = 0;  // per mille
  int p_port_flip = 0;  // per mille
  int n_dst = 6;
  int len_mode = 0;  // 0 mixed, 1 two-flit, 2 maximum
  bit compliant = 1;
  bit check_stall = 0;
  bit fixed_class = 0;
  int the_class = 0;
  int lat_max_unordered = 0;
  int lat_max_ordered = 0;
  int takes_window = 0;
  longint window_start = -1;
  longint window_end = -1;
  int takes_in_window = 0;
  int flits_in_window[NS];  // host beats plus one header flit per packet
  bit req_blocked = 0;  // host-room test holds request room at zero
  bit race_check = 0;  // lookups classified and every drop and freeze tied to one

  function automatic void fail(string msg);
    $display("FAIL %s (cycle %0d)", msg, cyc);
    errors++;
  endfunction

  // packet generation
  function automatic int rnd(int n);
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic packet make_packet(int stream, int cls, bit ordered, int len, int dst);
    packet p;
    int pay;
    p = new();
    p.num = pkts.size();
    p.stream = stream;
    p.cmd = '0;
    p.cmd.dst_nid = NID_W'(dst);
    p.cmd.cls = CLASS_W'(cls);
    p.cmd.ordered = ordered;
    p.cmd.ctx = CTX_W'($urandom);
    p.cmd.rank = RANK_W'($urandom);
    p.cmd.tag = TAG_W'(p.num);
    p.cmd.opcode = OPCODE_W'(rnd(2));
    p.cmd.len = LEN_W'(len);
    p.cmd.cookie = COOKIE_W'(p.num);
    p.good = 1;
    if (rnd(100) < p_bad) begin
      p.good = 0;
      if (rnd(2) == 0) begin
        p.bad_opcode = 1;
        p.cmd.opcode = OPCODE_W'(2 + rnd(6));
      end else begin
        p.cmd.len = LEN_W'(MAX_PAYLOAD_BYTES + 1 + rnd(3000));
      end
    end
    pay = (int'(p.cmd.len) + 63) / 64;
    p.nbeats = (pay == 0) ? 1 : pay;
    if (rnd(100) < p_mismatch) begin
      if (rnd(2) == 0 && p.nbeats > 1) begin
        p.nbeats = 1 + rnd(p.nbeats - 1);
      end else begin
        p.nbeats = p.nbeats + 1 + rnd(3);
      end
    end
    p.mismatch = p.good && (p.nbeats != ((pay == 0) ? 1 : pay));
    p.beats = new[p.nbeats];
    foreach (p.beats[i]) begin
      for (int w = 0; w < FLIT_W / 32; w++) begin
        p.beats[i][w*32+:32] = $urandom;
      end
    end
    pkts.push_back(p);
    by_cookie[p.num] = p;
    host_q[stream].push_back(p.num);
    return p;
  endfunction

  function automatic int pick_len();
    case (len_mode)
      1: return 1 + rnd(64);
      2: return MAX_PAYLOAD_BYTES;
      default: begin
        int r;
        r = rnd(100);
        if (r < 10) return 0;
        if (r < 60) return 1 + rnd(128);
        if (r < 90) return 1 + rnd(1024);
        return 1 + rnd(MAX_PAYLOAD_BYTES);
      end
    endcase
  endfunction

  function automatic void gen_random(int count);
    for (int i = 0; i < count; i++) begin
      int s;
      int cls;
      bit ordered;
      s = rnd(NS);
      cls = fixed_class ? the_class : rnd(NUM_CLASSES);
      ordered = (rnd(100) < p_ordered);
      void'(make_packet(s, cls, ordered, pick_len(), 'h100 + rnd(n_dst)));
    end
  endfunction

  // host drivers
  int cur_pkt[NS];
  int cur_beat[NS];
  bit in_pkt[NS];
  int gap_wait[NS];
  int stall_run[NS];
  bit hold_host[NS];
  bit inj_tready_seen[NS];

  function automatic int choose_next(int s);
    // a room-aware host offers the oldest packet whose class shows room
    for (int i = 0; i < host_q[s].size(); i++) begin
      packet p;
      p = pkts[host_q[s][i]];
      if (!compliant || inj_room[s][p.cmd.cls]) begin
        host_q[s].delete(i);
        return p.num;
      end
    end
    return -1;
  endfunction

  task automatic drive_hosts();
    for (int s = 0; s < NS; s++) begin
      if (inj_tvalid[s] && !inj_tready_seen[s]) begin
        continue;  // beat held until accepted
      end
      inj_tvalid[s] = 1'b0;
      if (hold_host[s]) begin
        continue;
      end
      if (!in_pkt[s]) begin
        if (gap_wait[s] > 0) begin
          gap_wait[s]--;
          continue;
        end
        cur_pkt[s] = choose_next(s);
        if (cur_pkt[s] < 0) begin
          continue;
        end
        in_pkt[s]   = 1;
        cur_beat[s] = 0;
      end else if (rnd(100) < p_gap) begin
        continue;
      end
      begin
        packet p;
        p = pkts[cur_pkt[s]];
        inj_tvalid[s] = 1'b1;
        inj_tdata[s] = p.beats[cur_beat[s]];
        inj_tkeep[s] = '1;
        inj_tlast[s] = (cur_beat[s] == p.nbeats - 1);
        inj_tuser[s] = (cur_beat[s] == 0) ? CMD_W'(p.cmd) : CMD_W'($urandom);
      end
    end
  endtask

  task automatic sample_hosts();
    for (int s = 0; s < NS; s++) begin
      inj_tready_seen[s] = 1'b0;
      if (inj_tvalid[s] && inj_tready[s]) begin
        packet p;
        inj_tready_seen[s] = 1'b1;
        p = pkts[cur_pkt[s]];
        if (cyc >= window_start && cyc < window_end) begin
          flits_in_window[s] += (cur_beat[s] == 0) ? 2 : 1;
        end
        if (cur_beat[s] == 0) begin
          p.first_cycle = cyc;
          p.order = int'(cyc) * 2 + s;
          p.sel_mark = sel_total;
        end
        stall_run[s] = 0;
        cur_beat[s]++;
        if (cur_beat[s] == p.nbeats) begin
          in_pkt[s]   = 0;
          gap_wait[s] = (rnd(100) < p_gap) ? rnd(6) : 0;
        end
      end else if (inj_tvalid[s] && cur_beat[s] > 0) begin
        stall_run[s]++;
        if (check_stall && stall_run[s] > 1) begin
          fail($sformatf(
               "stream %0d tready low for %0d cycles inside packet %0d", s, stall_run[s], cur_pkt[s]
               ));
        end
      end
    end
  endtask

  // id tracker stand-in
  int id_count;

  task automatic drive_ids();
    id_valid = (rnd(100) < p_id);
    id = PKT_ID_W'(id_count);
    id_gen = GEN_W'(id_count >> PKT_ID_W);
  endtask

  // flow table stand-in
  int     flow_count   [int];
  int     flow_pin     [int];
  bit     flow_frozen  [int];
  bit     flow_kept    [int];
  int     lk_due_flow  [$];
  longint lk_due_cycle [$];
  // the table answers with its state as of the request cycle
  bit     lk_due_busy  [$];
  bit     lk_due_frozen[$];
  int     lk_due_port  [$];
  longint lk_res_req;  // request cycle of this cycle's result
  int     lk_res_flow;
  int     outstanding  [$];  // taken ordered packets not yet acked
  longint take_cycle   [$];  // take cycle of each outstanding packet
  longint freeze_seen  [int];  // cycle of the last pin-down freeze of a flow
  longint frozen_result[int];  // cycle of the last lookup result showing a flow frozen
  longint timeout_seen [int];
  longint resume_seen  [int];
  // resumes of one flow, each presented in its cycle
  int     resume_flow_q [$];
  longint resume_cycle_q[$];
  bit     resume_repin_q[$];
  int     ack_now      [$];  // packet numbers to ack, one per cycle when no random ack is due
  bit     timeout_now  [int];  // packets of ack_now that time out instead

  function automatic int fcount(int f);
    return flow_count.exists(f) ? flow_count[f] : 0;
  endfunction

  // The table applies a resume before an update freeze or a timeout of the
  // same cycle, so a freeze presented with the resume stands.
  function automatic void apply_resume(int f, bit repin);
    resume_seen[f] = cyc;
    flow_frozen[f] = 0;
    if (repin) flow_kept[f] = 0;
    if (freeze_seen.exists(f) && freeze_seen[f] == cyc) flow_frozen[f] = 1;
    if (timeout_seen.exists(f) && timeout_seen[f] == cyc) begin
      flow_frozen[f] = 1;
      flow_kept[f]   = 1;
    end
  endfunction

  task automatic drive_flow_table();
    int n_ripe;
    // updates presented this cycle
    if (flow_upd_valid) begin
      int f;
      f = int'(flow_upd_flow);
      if (flow_upd_send) begin
        flow_count[f] = fcount(f) + 1;
        flow_pin[f]   = int'(flow_upd_port);
      end
      if (flow_upd_freeze) begin
        flow_frozen[f] = 1;
        freeze_seen[f] = cyc;
        if (!(flow_pin.exists(f) && port_down[flow_pin[f]])) begin
          fail($sformatf("flow %0d frozen while its pinned port is up", f));
        end
      end
    end
    // acks, timeouts and resumes
    flow_dec_valid = 1'b0;
    flow_dec_flow = '0;
    flow_dec_cls = '0;
    n_ripe = 0;
    foreach (take_cycle[i]) begin
      if (cyc > take_cycle[i] + longint'(ack_delay)) n_ripe++;
    end
    // the oldest packet whose ack is due joins the explicit acks
    if (ack_spread > 0 && ack_now.size() == 0) begin
      foreach (outstanding[i]) begin
        if (ack_now.size() == 0 &&
            cyc >= take_cycle[i] + longint'(pkts[outstanding[i]].ack_wait)) begin
          ack_now.push_back(outstanding[i]);
        end
      end
    end
    if (n_ripe > 0 && rnd(100) < p_ack) begin
      int k;
      packet p;
      k = rnd(n_ripe);
      p = pkts[outstanding[k]];
      outstanding.delete(k);
      take_cycle.delete(k);
      flow_count[int'(flow_hash(p.cmd.dst_nid, p.cmd.cls))]--;
      flow_dec_valid = 1'b1;
      flow_dec_flow = FLOW_W'(flow_hash(p.cmd.dst_nid, p.cmd.cls));
      flow_dec_cls = p.cmd.cls;
      class_dec(int'(p.cmd.cls));
      if (rnd(1000) < p_timeout) begin
        flow_frozen[int'(flow_hash(p.cmd.dst_nid, p.cmd.cls))] = 1;
        flow_kept[int'(flow_hash(p.cmd.dst_nid, p.cmd.cls))] = 1;
        timeout_seen[int'(flow_hash(p.cmd.dst_nid, p.cmd.cls))] = cyc;
      end
    end else if (ack_now.size() > 0) begin
      int k;
      packet p;
      int f;
      p = pkts[ack_now.pop_front()];
      k = -1;
      foreach (outstanding[i]) begin
        if (outstanding[i] == p.num) k = i;
      end
      if (k < 0) begin
        fail($sformatf("ack of packet %0d, which is not out", p.num));
      end else begin
        outstanding.delete(k);
        take_cycle.delete(k);
        f = int'(flow_hash(p.cmd.dst_nid, p.cmd.cls));
        flow_count[f]--;
        flow_dec_valid = 1'b1;
        flow_dec_flow  = FLOW_W'(f);
        flow_dec_cls   = p.cmd.cls;
        class_dec(int'(p.cmd.cls));
        if (timeout_now.exists(p.num)) begin
          flow_frozen[f]  = 1;
          flow_kept[f]    = 1;
          timeout_seen[f] = cyc;
        end
      end
    end
    if (rnd(1000) < p_resume) begin
      foreach (flow_frozen[f]) apply_resume(f, 1);
    end
    for (int i = resume_flow_q.size() - 1; i >= 0; i--) begin
      if (resume_cycle_q[i] == cyc) begin
        apply_resume(resume_flow_q[i], resume_repin_q[i]);
        resume_flow_q.delete(i);
        resume_cycle_q.delete(i);
        resume_repin_q.delete(i);
      end
    end
    // lookup results, two cycles after the request
    flow_lk_res_valid = 1'b0;
    flow_lk_port = '0;
    flow_lk_busy = 1'b0;
    flow_lk_frozen = 1'b0;
    if (lk_due_cycle.size() > 0 && lk_due_cycle[0] == cyc) begin
      int f;
      f = lk_due_flow.pop_front();
      lk_res_flow = f;
      void'(lk_due_cycle.pop_front());
      flow_lk_res_valid = 1'b1;
      flow_lk_busy = lk_due_busy.pop_front();
      flow_lk_frozen = lk_due_frozen.pop_front();
      flow_lk_port = PORT_W'(lk_due_port.pop_front());
      lk_res_req = cyc - 2;
      if (flow_lk_frozen) frozen_result[f] = cyc;
    end
  endtask

  // port choice stand-in
  bit adapt_due;
  int adapt_ptr = 0;

  task automatic drive_adapt();
    adapt_valid = 1'b0;
    adapt_port  = '0;
    if (adapt_due) begin
      for (int k = 0; k < NP; k++) begin
        int q;
        q = (adapt_ptr + k) % NP;
        if (!port_down[q]) begin
          adapt_valid = 1'b1;
          adapt_port  = PORT_W'(q);
          break;
        end
      end
      adapt_ptr = (adapt_ptr + 1) % NP;
    end
  endtask

  // egress stand-in
  // By default each VC has a pool of its own, and the whole response pool
  // counts as the response reserve. With shared_egress set, both VCs share a
  // buffer of EGRESS_FLITS of which the last EGRESS_RSP_RESERVE are kept for
  // responses, as in brg_egress_buf.
  bit shared_egress = 0;
  int occ               [NP] [NUM_DATA_VCS];
  longint rsp_drain_cyc [NP] [           $];
  int room              [NP] [NUM_DATA_VCS];
  int pending_alloc     [NP] [           $];
  int alloc_vc_q        [NP] [           $];
  int drain_q           [NP] [           $];  // vc of each flit held in egress
  int last_alloc_flits  [NP];
  int last_alloc_vc     [NP];
  bit last_alloc        [NP];
  bit in_egr_pkt        [NP];
  int egr_pkt           [NP];
  int egr_flit          [NP];
  int egr_flits_expected[NP];

  task automatic drive_egress();
    for (int p = 0; p < NP; p++) begin
      if (last_alloc[p]) begin
        if (shared_egress) occ[p][last_alloc_vc[p]] += last_alloc_flits[p];
        else room[p][last_alloc_vc[p]] -= last_alloc_flits[p];
        last_alloc[p] = 0;
      end
      if (drain_q[p].size() > 0 && rnd(100) < p_drain) begin
        int v;
        v = drain_q[p].pop_front();
        if (shared_egress) begin
          occ[p][v]--;
          if (v == 1) rsp_drain_cyc[p].push_back(cyc);
        end else begin
          room[p][v]++;
        end
      end
      if (shared_egress) begin
        int held_rsp;
        held_rsp = (occ[p][1] > EGRESS_RSP_RESERVE) ? occ[p][1] : EGRESS_RSP_RESERVE;
        room[p][0] = EGRESS_FLITS - occ[p][0] - held_rsp;
        room[p][1] = EGRESS_FLITS - occ[p][0] - occ[p][1];
        egr_rsp_spare[p] = 8'((occ[p][1] < EGRESS_RSP_RESERVE) ? EGRESS_RSP_RESERVE - occ[p][1] : 0);
      end else begin
        egr_rsp_spare[p] = 8'((room[p][1] > 255) ? 255 : room[p][1]);
      end
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        int r;
        r = room[p][v];
        if (req_blocked && v == 0) begin
          r = 0;
        end
        egr_room[p][v] = 8'((r > 255) ? 255 : r);
      end
      if (p_port_flip > 0 && rnd(1000) < p_port_flip) begin
        port_down[p] = !port_down[p];
      end
    end
  endtask

  function automatic bit [FLIT_W-1:0] expected_flit(packet p, int k);
    int pay;
    pay = (int'(p.cmd.len) + 63) / 64;
    if (k < p.nbeats && k < pay) begin
      return p.beats[k];
    end
    return '0;
  endfunction

  task automatic sample_egress();
    for (int p = 0; p < NP; p++) begin
      if (egr_alloc_valid[p]) begin
        int v;
        v = int'(egr_alloc_vc[p]);
        if (v >= NUM_DATA_VCS) begin
          fail($sformatf("alloc on port %0d for vc %0d", p, v));
          v = 0;
        end
        if (int'(egr_alloc_flits[p]) > room[p][v] || (req_blocked && v == 0)) begin
          fail($sformatf(
               "alloc of %0d flits on port %0d vc %0d with room %0d",
               egr_alloc_flits[p],
               p,
               v,
               room[p][v]
               ));
        end
        if (port_down[p]) begin
          fail($sformatf("alloc on down port %0d", p));
        end
        last_alloc[p] = 1;
        last_alloc_vc[p] = v;
        last_alloc_flits[p] = int'(egr_alloc_flits[p]);
        pending_alloc[p].push_back(int'(egr_alloc_flits[p]));
        alloc_vc_q[p].push_back(v);
      end
      if (egr_wr_valid[p]) begin
        side_t sd;
        sd = egr_wr_side[p];
        if (sd.ctrl || sd.pool) begin
          fail($sformatf("port %0d flit with ctrl or pool set", p));
        end
        if (sd.head) begin
          hdr_t  h;
          packet pk;
          if (in_egr_pkt[p]) begin
            fail($sformatf("port %0d head inside packet %0d", p, egr_pkt[p]));
          end
          h = hdr_t'(egr_wr_data[p][HDR_FIELDS_W-1:0]);
          if (egr_wr_data[p][FLIT_W-1:HDR_FIELDS_W] != '0) begin
            fail($sformatf("port %0d header upper bits not zero", p));
          end
          if (!by_cookie.exists(int'(h.tag))) begin
            fail($sformatf("port %0d header of unknown packet tag %0d", p, h.tag));
            continue;
          end
          pk = by_cookie[int'(h.tag)];
          if (pk.abandoned) fail($sformatf("packet %0d from before the reset sent", pk.num));
          pk.seen_egress++;
          pk.sent_header = 1;
          pk.hdr_cycle   = cyc;
          pk.out_vc      = int'(sd.vc);
          if (pk.seen_egress > 1) fail($sformatf("packet %0d sent twice", pk.num));
          if (!pk.good) fail($sformatf("bad packet %0d sent", pk.num));
          if (pk.seen_take != 1 || pk.port != p) begin
            fail($sformatf("packet %0d on port %0d without a matching take", pk.num, p));
          end
          if (h.dst_nid != pk.cmd.dst_nid || h.src_nid != cfg.local_nid || h.cls != pk.cmd.cls ||
              h.ordered != pk.cmd.ordered || h.opcode != pk.cmd.opcode || h.ctx != pk.cmd.ctx ||
              h.rank != pk.cmd.rank || h.len != pk.cmd.len || h.rsvd != '0) begin
            fail($sformatf("packet %0d header fields wrong", pk.num));
          end
          if (int'(h.pkt_id) != pk.id || int'(h.gen) != pk.gen) begin
            fail($sformatf(
                 "packet %0d header id %0d gen %0d, taken %0d gen %0d",
                 pk.num,
                 h.pkt_id,
                 h.gen,
                 pk.id,
                 pk.gen
                 ));
          end
          if (sd.vc != expected_vc(pk)) begin
            fail($sformatf("packet %0d on vc %0d, selected with class map bit %0d", pk.num, sd.vc,
                           pk.sel_vc));
          end
          if (pending_alloc[p].size() == 0) begin
            fail($sformatf("port %0d packet without allocation", p));
          end else begin
            int fl;
            fl = pending_alloc[p].pop_front();
            void'(alloc_vc_q[p].pop_front());
            if (fl != (int'(pk.cmd.len) + 63) / 64 + 1) begin
              fail($sformatf("packet %0d allocated %0d flits", pk.num, fl));
            end
          end
          begin
            int lat;
            lat = int'(cyc - pk.first_cycle);
            if (pk.cmd.ordered) begin
              if (lat > lat_max_ordered) lat_max_ordered = lat;
            end else begin
              if (lat > lat_max_unordered) lat_max_unordered = lat;
            end
          end
          in_egr_pkt[p] = 1;
          hdr_seq[p].push_back(pk.num);
          egr_pkt[p] = pk.num;
          egr_flit[p] = 0;
          egr_flits_expected[p] = (int'(pk.cmd.len) + 63) / 64 + 1;
        end else begin
          packet pk;
          if (!in_egr_pkt[p]) begin
            fail($sformatf("port %0d body flit outside a packet", p));
            continue;
          end
          pk = pkts[egr_pkt[p]];
          if (egr_wr_data[p] != expected_flit(pk, egr_flit[p] - 1)) begin
            fail($sformatf("packet %0d payload flit %0d wrong", pk.num, egr_flit[p] - 1));
          end
          if (sd.vc != expected_vc(pk)) begin
            fail($sformatf("packet %0d body on vc %0d", pk.num, sd.vc));
          end
        end
        drain_q[p].push_back(int'(sd.vc));
        egr_flit[p]++;
        if (sd.tail != (egr_flit[p] == egr_flits_expected[p])) begin
          fail($sformatf(
               "port %0d packet %0d tail at flit %0d of %0d",
               p,
               egr_pkt[p],
               egr_flit[p],
               egr_flits_expected[p]
               ));
        end
        if (sd.tail) begin
          in_egr_pkt[p] = 0;
        end
      end
    end
  endtask

  // takes and order
  int last_order_taken[int];  // per class, first-beat order of the last ordered take
  int take_seq[NP][$];  // per port, packets in the order of their takes
  int hdr_seq[NP][$];  // per port, packets in the order of their headers at the egress

  task automatic sample_takes();
    if (id_take) begin
      packet pk;
      int port;
      int f;
      if (!id_valid) fail("id taken while none offered");
      if (!by_cookie.exists(int'(id_rec.cookie))) begin
        fail($sformatf("take of unknown cookie %0d", id_rec.cookie));
        return;
      end
      pk = by_cookie[int'(id_rec.cookie)];
      if (pk.abandoned) fail($sformatf("packet %0d from before the reset taken", pk.num));
      pk.seen_take++;
      if (pk.seen_take > 1) fail($sformatf("packet %0d taken twice", pk.num));
      if (!pk.good) fail($sformatf("bad packet %0d taken", pk.num));
      f = int'(flow_hash(pk.cmd.dst_nid, pk.cmd.cls));
      if (id_rec.flow != FLOW_W'(f) || id_rec.ordered != pk.cmd.ordered ||
          id_rec.dst_nid != pk.cmd.dst_nid || id_rec.cls != pk.cmd.cls) begin
        fail($sformatf("packet %0d id record wrong", pk.num));
      end
      pk.id  = int'(id);
      pk.gen = int'(id_gen);
      id_count++;
      port = -1;
      for (int p = 0; p < NP; p++) begin
        if (egr_alloc_valid[p]) port = p;
      end
      if (port < 0) fail($sformatf("packet %0d taken without an allocation", pk.num));
      pk.port = port;
      if (port >= 0) take_seq[port].push_back(pk.num);
      if (pk.cmd.ordered) begin
        int c;
        c = int'(pk.cmd.cls);
        if (last_order_taken.exists(c) && pk.order < last_order_taken[c]) begin
          fail($sformatf(
               "ordered packet %0d of class %0d dispatched out of first-beat order", pk.num, c));
        end
        last_order_taken[c] = pk.order;
        if (!flow_lk_res_valid) begin
          fail($sformatf("ordered packet %0d taken without a flow lookup", pk.num));
        end else begin
          // pin-down freezes after the request reach the dispatch by its own forwarding
          if (flow_lk_frozen || (freeze_seen.exists(f) && freeze_seen[f] > lk_res_req)) begin
            fail($sformatf("packet %0d of a frozen flow sent", pk.num));
          end
          if (flow_lk_busy && int'(flow_lk_port) != port) begin
            fail($sformatf("packet %0d of a busy flow left its pinned port", pk.num));
          end
          // sends after the request are not in the result but still pin the flow
          if ((fcount(f) != 0 || (flow_kept.exists(f) && flow_kept[f])) && flow_pin[f] != port) begin
            fail($sformatf("packet %0d left the port of an earlier packet of its flow", pk.num));
          end
        end
        if (ack_spread > 0) pk.ack_wait = ack_delay + rnd(ack_spread + 1);
        outstanding.push_back(pk.num);
        take_cycle.push_back(cyc);
      end
      if (cyc >= window_start && cyc < window_end) begin
        takes_in_window++;
      end
    end
  endtask

  // events
  task automatic sample_events();
    if (evt_valid && evt_ready) begin
      evt_error_t e;
      packet pk;
      if (evt.kind != EVT_ERROR) begin
        fail($sformatf("event of type %0d", evt.kind));
        return;
      end
      e = evt_error_t'(evt.body);
      if (!by_cookie.exists(int'(e.cookie))) begin
        fail($sformatf("event for unknown cookie %0d", e.cookie));
        return;
      end
      pk = by_cookie[int'(e.cookie)];
      if (pk.abandoned) fail($sformatf("event for packet %0d from before the reset", pk.num));
      if (int'(e.source) != pk.stream) begin
        fail($sformatf("event for packet %0d from source %0d", pk.num, e.source));
      end
      case (e.code)
        ERR_LEN_MISMATCH: begin
          pk.seen_len_evt++;
          if (!pk.mismatch) fail($sformatf("length mismatch event for packet %0d", pk.num));
          if (e.detail != {16'b0, pk.cmd.opcode, pk.cmd.len}) begin
            fail($sformatf("packet %0d mismatch detail wrong", pk.num));
          end
        end
        ERR_BAD_OPCODE, ERR_BAD_LENGTH: begin
          pk.seen_bad_evt++;
          if (pk.good || (e.code == ERR_BAD_OPCODE) != pk.bad_opcode) begin
            fail($sformatf("bad command event %0d for packet %0d", e.code, pk.num));
          end
        end
        ERR_FROZEN_DROP, ERR_PIN_DOWN_DROP: begin
          int f;
          f = int'(flow_hash(pk.cmd.dst_nid, pk.cmd.cls));
          pk.seen_drop_evt++;
          if (!pk.good || !pk.cmd.ordered) begin
            fail($sformatf("drop event for packet %0d", pk.num));
          end
          if (e.code == ERR_PIN_DOWN_DROP && !(freeze_seen.exists(
                  f
              ) && freeze_seen[f] >= pk.first_cycle)) begin
            fail($sformatf("pin-down drop of packet %0d without a freeze", pk.num));
          end
          if (e.code == ERR_FROZEN_DROP && !(frozen_result.exists(
                  f
              ) && frozen_result[f] >= pk.first_cycle) && !(freeze_seen.exists(
                  f
              ) && freeze_seen[f] >= pk.first_cycle)) begin
            fail($sformatf("frozen drop of packet %0d without a frozen lookup", pk.num));
          end
        end
        default: fail($sformatf("error code %0d", e.code));
      endcase
    end
  endtask

  // cycle loop
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic drive_all();
    drive_class_write();
    drive_flow_table();
    drive_adapt();
    drive_ids();
    drive_egress();
    drive_hosts();
    evt_ready = (rnd(100) < p_evt_ready);
  endtask

  task automatic sample_all();
    sample_hosts();
    sample_takes();
    sample_egress();
    sample_events();
    sample_class();
    adapt_due = adapt_req_valid;
    if (flow_lk_valid) begin
      int f;
      f = int'(flow_lk_flow);
      lk_due_flow.push_back(f);
      lk_due_cycle.push_back(cyc + 2);
      lk_due_busy.push_back((fcount(f) != 0) || (flow_kept.exists(f) && flow_kept[f]));
      lk_due_frozen.push_back(flow_frozen.exists(f) && flow_frozen[f]);
      lk_due_port.push_back(flow_pin.exists(f) ? flow_pin[f] : 0);
    end
    if (race_check) race_sample();
  endtask

  // one process drives and samples every cycle, so the monitors are elaborated once
  initial begin
    forever begin
      @(negedge clk);
      drive_all();
      #4;
      if ((!rst_n || !run) && inj_tready != '0) fail("tready while in reset or not running");
      if (rst_n) sample_all();
      @(posedge clk);
      cyc++;
    end
  end

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  function automatic bit all_done();
    foreach (pkts[i]) begin
      packet p;
      p = pkts[i];
      if (p.abandoned) continue;
      if (p.good && p.seen_egress == 0 && p.seen_drop_evt == 0) return 0;
      if (p.good && p.seen_egress != 0 && p.sent_header && in_egr_pkt[p.port] &&
          egr_pkt[p.port] == p.num)
        return 0;
      if (!p.good && p.seen_bad_evt == 0) return 0;
      if (p.mismatch && p.seen_len_evt == 0) return 0;
    end
    for (int s = 0; s < NS; s++) begin
      if (host_q[s].size() != 0 || in_pkt[s]) return 0;
    end
    return 1;
  endfunction

  task automatic run_until_done(int limit);
    int n;
    n = 0;
    while (!all_done() && n < limit) begin
      step();
      n++;
    end
    if (!all_done()) begin
      int missing;
      missing = 0;
      foreach (pkts[i]) begin
        packet p;
        p = pkts[i];
        if (p.abandoned) continue;
        if ((p.good && p.seen_egress == 0 && p.seen_drop_evt == 0) ||
            (!p.good && p.seen_bad_evt == 0) || (p.mismatch && p.seen_len_evt == 0)) begin
          if (missing < 10) begin
            $display("  missing packet %0d stream %0d cls %0d ordered %0d len %0d good %0d", p.num,
                     p.stream, p.cmd.cls, p.cmd.ordered, p.cmd.len, p.good);
          end
          missing++;
        end
      end
      fail($sformatf("%0d packets not accounted for after %0d cycles", missing, limit));
    end
  endtask

  task automatic final_checks();
    // drain a little so late events show up as duplicates
    repeat (50) step();
    foreach (pkts[i]) begin
      packet p;
      p = pkts[i];
      if (p.abandoned) continue;
      if (p.good) begin
        if (p.seen_egress + p.seen_drop_evt != 1) begin
          fail($sformatf(
               "packet %0d sent %0d times and dropped %0d times",
               p.num,
               p.seen_egress,
               p.seen_drop_evt
               ));
        end
        if (p.seen_drop_evt != 0 && p.seen_take != 0) begin
          fail($sformatf("dropped packet %0d took an id", p.num));
        end
      end else if (p.seen_bad_evt != 1 || p.seen_egress != 0) begin
        fail($sformatf(
             "bad packet %0d: %0d events, sent %0d times", p.num, p.seen_bad_evt, p.seen_egress));
      end
      if (p.seen_len_evt != (p.mismatch ? 1 : 0)) begin
        fail($sformatf("packet %0d: %0d length events", p.num, p.seen_len_evt));
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (pending_alloc[p].size() != 0) fail($sformatf("port %0d allocation never used", p));
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    repeat (3) step();
    run = 1'b1;
  endtask

  // tests
  task automatic test_random();
    gen_random(n_pkts);
    run_until_done(200000);
  endtask

  task automatic test_latency();
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    for (int i = 0; i < 40; i++) begin
      packet p;
      p = make_packet(i % 2, rnd(NUM_CLASSES), i % 4 >= 2, pick_len(), 'h200 + i);
      run_until_done(400);
      repeat (30) step();
    end
    $display("latency: unordered %0d cycles, ordered %0d cycles", lat_max_unordered,
             lat_max_ordered);
    if (lat_max_unordered > LAT_UNORDERED) fail("unordered latency over budget");
    if (lat_max_ordered > LAT_ORDERED) fail("ordered latency over budget");
  endtask

  task automatic test_throughput(bit ordered_mix, bit one_class);
    int window;
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 100;
    len_mode = 1;
    room_cap = 250;
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
    end
    for (int i = 0; i < 1200; i++) begin
      for (int s = 0; s < NS; s++) begin
        void'(make_packet(
            s,
            one_class ? 3 : rnd(
                NUM_CLASSES
            ),
            ordered_mix && rnd(
                2
            ) == 1,
            1 + rnd(
                64
            ),
            'h300 + rnd(
                4)
        ));
      end
    end
    window = 1000;
    window_start = 200;
    window_end = window_start + longint'(window);
    run_until_done(20000);
    $display("throughput: %0d dispatches in %0d cycles", takes_in_window, window);
    if (takes_in_window < window - 4) begin
      fail($sformatf("dispatch rate %0d per %0d cycles", takes_in_window, window));
    end
  endtask

  // both streams at full rate in packets of 1 to 64 payload flits on request classes, with the
  // ports paced near line rate; the room bits must keep each stream at one flit per cycle
  task automatic test_stream_rate();
    int window;
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 70;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 100;
    set_class_map(8'b1111_0000);
    room_cap = 127;
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
    end
    for (int i = 0; i < 500; i++) begin
      for (int s = 0; s < NS; s++) begin
        void'(make_packet(s, rnd(4), 0, 64 * (1 + rnd(64)), 'h500 + rnd(4)));
      end
    end
    window = 10000;
    window_start = 1000;
    window_end = window_start + longint'(window);
    run_until_done(60000);
    for (int s = 0; s < NS; s++) begin
      $display("stream_rate: stream %0d took %0d flits in %0d cycles", s, flits_in_window[s],
               window);
      if (flits_in_window[s] * 100 < window * 97) begin
        fail($sformatf("stream %0d took %0d flits in %0d cycles", s, flits_in_window[s], window));
      end
    end
  endtask

  task automatic test_alternate();
    // one ordered flow alternating streams, stream 0 held by a long packet before each
    p_gap = 0;
    p_mismatch = 0;
    p_bad = 0;
    p_ordered = 0;
    for (int i = 0; i < 30; i++) begin
      void'(make_packet(0, 1, 0, MAX_PAYLOAD_BYTES, 'h400));
      void'(make_packet(0, 2, 1, 64, 'h401));
      void'(make_packet(1, 2, 1, 64, 'h401));
      void'(make_packet(1, 2, 1, 1 + rnd(300), 'h401));
    end
    // same-cycle first beats of one flow on both streams
    for (int i = 0; i < 20; i++) begin
      void'(make_packet(0, 5, 1, 64, 'h402));
      void'(make_packet(1, 5, 1, 64, 'h402));
    end
    run_until_done(100000);
  endtask

  task automatic test_host_room();
    int n_req;
    int n_rsp;
    p_gap = 0;
    p_mismatch = 0;
    p_bad = 0;
    p_evt_ready = 100;
    check_stall = 1;
    set_class_map(8'b1111_0000);
    req_blocked = 1;
    hold_host[1] = 1;
    for (int i = 0; i < 12; i++) void'(make_packet(0, 0, 0, MAX_PAYLOAD_BYTES, 'h500));
    n_req = 12;
    for (int i = 0; i < 6; i++) void'(make_packet(0, 0, 1, MAX_PAYLOAD_BYTES, 'h501));
    n_req += 6;
    repeat (600) step();
    if (inj_room[0][0]) fail("request class still shows room with its egress blocked");
    if (!inj_room[0][5]) fail("response class shows no room while requests hold the buffer");
    for (int i = 0; i < 4; i++) void'(make_packet(0, 5, 0, MAX_PAYLOAD_BYTES, 'h502));
    void'(make_packet(0, 6, 1, 200, 'h503));
    n_rsp = 5;
    repeat (800) step();
    foreach (pkts[i]) begin
      if (i >= n_req && pkts[i].seen_egress == 0) begin
        fail($sformatf("response packet %0d not sent while requests are blocked", i));
      end
      if (i < n_req && pkts[i].seen_take != 0) begin
        fail($sformatf("request packet %0d sent with no egress room", i));
      end
    end
    req_blocked  = 0;
    hold_host[1] = 0;
    run_until_done(50000);
  endtask

  task automatic test_room_pending();
    // class 0 is left exactly one flit above a maximum packet, then a two-flit packet is
    // followed at once by a maximum one: the second must wait for room
    p_gap = 0;
    p_mismatch = 0;
    p_bad = 0;
    p_evt_ready = 100;
    check_stall = 1;
    req_blocked = 1;
    hold_host[1] = 1;
    for (int i = 0; i < 6; i++) void'(make_packet(0, 0, 0, 64, 'h700));
    repeat (100) step();
    void'(make_packet(0, 0, 0, 64, 'h700));
    void'(make_packet(0, 0, 0, MAX_PAYLOAD_BYTES, 'h701));
    repeat (300) step();
    req_blocked  = 0;
    hold_host[1] = 0;
    run_until_done(20000);
  endtask

  task automatic test_drops();
    // frozen flows and pinned ports going down
    p_ordered = 80;
    p_timeout = 300;
    p_resume = 20;
    p_ack = 10;
    n_dst = 4;
    p_port_flip = 3;
    gen_random(n_pkts);
    run_until_done(200000);
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  // Ordered packets of one flow entry at full rate on both streams, stream 1
  // under another class through an aliasing destination, while its pinned port
  // goes down and up. A pin-down drop is followed by the next packets of the
  // entry one and two cycles later, which must see the freeze.
  task automatic test_drop_alias();
    p_gap = 0;
    p_id = 100;
    p_evt_ready = 100;
    p_drain = 100;
    p_mismatch = 0;
    p_bad = 0;
    p_ack = 5;
    p_resume = 50;
    p_port_flip = 20;
    len_mode = 1;
    for (int i = 0; i < 600; i++) begin
      void'(make_packet(0, 3, 1'b1, pick_len(), 'h300));
      void'(make_packet(1, 2, 1'b1, pick_len(), 'h100));
    end
    if (flow_hash('h300, 3) != flow_hash('h100, 2)) fail("destinations of the test do not alias");
    run_until_done(200000);
    for (int p = 0; p < NP; p++) port_down[p] = 0;
  endtask

  task automatic clear_models();
    foreach (pkts[i]) pkts[i].abandoned = 1;
    for (int s = 0; s < NS; s++) begin
      host_q[s].delete();
      in_pkt[s] = 0;
      gap_wait[s] = 0;
      stall_run[s] = 0;
    end
    inj_tvalid = '0;
    flow_count.delete();
    flow_pin.delete();
    flow_frozen.delete();
    flow_kept.delete();
    lk_due_flow.delete();
    lk_due_cycle.delete();
    lk_due_busy.delete();
    lk_due_frozen.delete();
    lk_due_port.delete();
    outstanding.delete();
    take_cycle.delete();
    last_order_taken.delete();
    adapt_due = 0;
    class_clear();
    for (int p = 0; p < NP; p++) begin
      pending_alloc[p].delete();
      alloc_vc_q[p].delete();
      drain_q[p].delete();
      last_alloc[p] = 0;
      in_egr_pkt[p] = 0;
      for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
    end
  endtask

  task automatic test_reset();
    // reset in mid-traffic, a first beat offered in the first cycle after reset
    for (int round = 0; round < 3; round++) begin
      gen_random(150);
      repeat (300 + rnd(400)) step();
      rst_n = 1'b0;
      run   = 1'b0;
      clear_models();
      repeat (4) step();
      rst_n = 1'b1;
      void'(make_packet(0, 1, 1, 100, 'h600));
      void'(make_packet(1, 1, 1, 100, 'h600));
      gen_random(100);
      repeat (6) step();
      run = 1'b1;
      run_until_done(100000);
    end
  endtask

  `include "tests_class.svh"
  `include "tests_cov.svh"
  `include "tests_mutants.svh"
  `include "tests_resume.svh"
  `include "tests_dispatch.svh"
  `include "tests_room_review.svh"
  `include "tests_room_more.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // start just below a generation step so that both id and generation wrap in a run
    id_count = $urandom_range(15, 1) * NUM_PKT_IDS - $urandom_range(200, 1);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.local_nid = 20'h0abcd;
    inj_tvalid = '0;
    class_wr_valid = 1'b0;
    class_wr_map = '0;
    inj_tdata = '0;
    inj_tkeep = '0;
    inj_tlast = '0;
    inj_tuser = '0;
    port_down = '0;
    evt_ready = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
    end
    reset_dut();
    set_class_map(8'b1100_0100);
    case (test_name)
      "random": test_random();
      "random_noncompliant": begin
        compliant = 0;
        test_random();
      end
      "random_backpressure": begin
        p_id = 60;
        p_evt_ready = 30;
        p_drain = 20;
        room_cap = 90;
        for (int p = 0; p < NP; p++) for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
        test_random();
      end
      "latency": test_latency();
      "throughput": test_throughput(0, 0);
      "throughput_one_class": test_throughput(0, 1);
      "throughput_ordered": test_throughput(1, 0);
      "throughput_ordered_ack4": begin
        ack_delay = 4;
        test_throughput(1, 0);
      end
      "throughput_ordered_ack16": begin
        ack_delay = 16;
        test_throughput(1, 0);
      end
      "stream_rate": test_stream_rate();
      "alternate": test_alternate();
      "host_room": test_host_room();
      "drops": test_drops();
      "drop_alias": test_drop_alias();
      "room_contract": begin
        // buffers run full behind slow egress; a room-aware host never stalls inside a packet
        p_mismatch = 0;
        p_bad = 0;
        p_evt_ready = 100;
        p_gap = 10;
        check_stall = 1;
        p_drain = 8;
        room_cap = 70;
        for (int p = 0; p < NP; p++) for (int v = 0; v < NUM_DATA_VCS; v++) room[p][v] = room_cap;
        test_random();
      end
      "reset": test_reset();
      "room_pending": test_room_pending();
      "pad_stall": test_pad_stall();
      "event_stall": test_event_stall();
      "pin_table": test_pin_table();
      "resume_race": test_resume_race();
      "resume_random": test_resume_random();
      "lookup_ordered": test_lookup_ordered();
      "class_vc_select": test_class_vc_select();
      "class_vc_random": test_class_vc_random();
      "class_vc_full": test_class_vc_full();
      "starve_port": test_starve_port();
      "ordered_flows": test_ordered_flows();
      "room_starve": test_room_starve();
      "room_ordered": test_room_ordered();
      "room_class": test_room_class();
      "one_port_shared": test_one_port_shared();
      "merge_port": test_merge_port();
      "room_review_serial": test_room_review_serial();
      "room_review_remap": test_room_review_remap();
      "room_review_pair": test_room_review_pair();
      "room_response": test_room_response();
      "room_spare": test_room_spare();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    class_final();
    if (race_check) race_final();
    begin
      int n_ord, n_drop, n_mis, n_bad;
      n_ord  = 0;
      n_drop = 0;
      n_mis  = 0;
      n_bad  = 0;
      foreach (pkts[i]) begin
        if (pkts[i].cmd.ordered && pkts[i].seen_take != 0) n_ord++;
        n_drop += pkts[i].seen_drop_evt;
        n_mis += pkts[i].mismatch;
        n_bad += !pkts[i].good;
      end
      $display(
          "%0d packets, %0d cycles: %0d ordered sent, %0d dropped, %0d length mismatches, %0d bad",
          pkts.size(), cyc, n_ord, n_drop, n_mis, n_bad);
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
