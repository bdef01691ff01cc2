package brg_model_pkg;

  // sizes
  localparam int M_PORTS = 4;
  localparam int M_STREAMS = 2;
  localparam int M_CLASSES = 8;
  localparam int M_VCS = 3;
  localparam int M_RSV_CREDITS = 16;
  localparam int M_SHARED_CREDITS = 208;
  localparam int M_MAX_LEN = 4096;
  localparam int M_MAX_PAYLOAD_FLITS = 64;
  localparam int M_TICK_CYCLES = 1024;
  localparam int M_PKT_IDS = 4096;

  // header opcodes and ejection status
  localparam bit [2:0] OPC_DATA = 3'd0;
  localparam bit [2:0] OPC_MSG = 3'd1;
  localparam bit [2:0] ST_NONE = 3'd0;
  localparam bit [2:0] ST_MATCHED = 3'd1;
  localparam bit [2:0] ST_UNEXPECTED = 3'd2;
  localparam bit [2:0] ST_HANDED_OFF = 3'd3;
  localparam bit [2:0] ST_NOT_MATCHED = 3'd4;

  // event types
  localparam bit [3:0] EV_ACK = 4'd0;
  localparam bit [3:0] EV_TIMEOUT = 4'd1;
  localparam bit [3:0] EV_MATCH = 4'd2;
  localparam bit [3:0] EV_HANDOFF = 4'd3;
  localparam bit [3:0] EV_HANDOFF_DONE = 4'd4;
  localparam bit [3:0] EV_DISABLE_DONE = 4'd5;
  localparam bit [3:0] EV_RESUME_DONE = 4'd6;
  localparam bit [3:0] EV_POST_REJECTED = 4'd7;
  localparam bit [3:0] EV_CANCEL_DONE = 4'd8;
  localparam bit [3:0] EV_CANCEL_MISS = 4'd9;
  localparam bit [3:0] EV_PORT_DOWN = 4'd10;
  localparam bit [3:0] EV_PORT_UP = 4'd11;
  localparam bit [3:0] EV_ERROR = 4'd12;

  // error codes
  localparam bit [7:0] ERR_HDR_CRC = 8'd1;
  localparam bit [7:0] ERR_DST_NID = 8'd2;
  localparam bit [7:0] ERR_OVERRUN = 8'd3;
  localparam bit [7:0] ERR_FRAMING = 8'd4;
  localparam bit [7:0] ERR_LEN_MISMATCH = 8'd5;
  localparam bit [7:0] ERR_FROZEN_DROP = 8'd6;
  localparam bit [7:0] ERR_PIN_DOWN_DROP = 8'd7;
  localparam bit [7:0] ERR_BAD_OPCODE = 8'd8;
  localparam bit [7:0] ERR_BAD_COMMAND = 8'd9;
  localparam bit [7:0] ERR_CTX_STATE = 8'd10;
  localparam bit [7:0] ERR_BAD_LENGTH = 8'd11;
  localparam bit [7:0] ERR_CLASS_VC_BUSY = 8'd12;
  localparam bit [3:0] SRC_REG_BLOCK = 4'd14;

  // receive command ops
  localparam bit [2:0] RC_POST = 3'd0;
  localparam bit [2:0] RC_CANCEL = 3'd1;
  localparam bit [2:0] RC_CTX_ENABLE = 3'd2;
  localparam bit [2:0] RC_CTX_DISABLE = 3'd3;
  localparam bit [2:0] RC_RESUME_CTX = 3'd4;
  localparam bit [2:0] RC_RESUME_FLOW = 3'd5;

  // virtual channels
  localparam int VC_REQ = 0;
  localparam int VC_RSP = 1;
  localparam int VC_ACK = 2;

  // register offsets
  localparam bit [15:0] R_ID = 16'h0000;
  localparam bit [15:0] R_VERSION = 16'h0004;
  localparam bit [15:0] R_CONTROL = 16'h0008;
  localparam bit [15:0] R_LOCAL_NID = 16'h000C;
  localparam bit [15:0] R_CLASS_VC = 16'h0010;
  localparam bit [15:0] R_ADAPT_WEIGHT = 16'h0014;
  localparam bit [15:0] R_PORT_ENABLE = 16'h0018;
  localparam bit [15:0] R_PORT_STATUS = 16'h001C;
  localparam bit [15:0] R_TIMEOUT = 16'h0020;
  localparam bit [15:0] R_QUIET = 16'h0024;
  localparam bit [15:0] R_ACK_TIMER = 16'h0028;
  localparam bit [15:0] R_EVENT_ENABLE = 16'h002C;
  localparam bit [15:0] R_IRQ_CAUSE = 16'h0030;
  localparam bit [15:0] R_IRQ_ENABLE = 16'h0034;
  localparam bit [15:0] R_ID_STATUS = 16'h0038;
  localparam bit [15:0] R_STORE_STATUS = 16'h003C;
  localparam bit [15:0] R_STALE_ACK = 16'h0040;
  localparam bit [15:0] R_CLASS_BUSY = 16'h0044;
  localparam bit [15:0] R_ORD_COUNT = 16'h0080;
  localparam bit [15:0] R_PORT_BASE = 16'h0100;
  localparam bit [15:0] R_PORT_STRIDE = 16'h0040;
  localparam bit [15:0] R_ERR_COUNT = 16'h0200;
  localparam bit [15:0] R_ERR_LAST = 16'h0210;

  // port counter offsets
  localparam bit [15:0] PC_RX_PKT = 16'h00;
  localparam bit [15:0] PC_RX_ACK = 16'h04;
  localparam bit [15:0] PC_CRC_ERR = 16'h08;
  localparam bit [15:0] PC_NID_ERR = 16'h0C;
  localparam bit [15:0] PC_OVERRUN = 16'h10;
  localparam bit [15:0] PC_FRAMING = 16'h14;
  localparam bit [15:0] PC_TX_PKT = 16'h18;
  localparam bit [15:0] PC_TX_ACK = 16'h1C;
  localparam bit [15:0] PC_TX_CTRL = 16'h20;
  localparam bit [15:0] PC_DISCARD = 16'h24;
  localparam bit [15:0] PC_EVT_LOST = 16'h28;

  // context window, and the lost-event cause of IRQ_CAUSE
  localparam bit [15:0] R_CTX_SELECT = 16'h0300;
  localparam bit [15:0] R_CTX_STATE = 16'h0304;
  localparam bit [15:0] R_CTX_NEXT_SEQ = 16'h0308;
  localparam bit [15:0] R_CTX_CNT = 16'h0320;
  localparam bit [31:0] CTX_SELECT_CLEAR = 32'h8000_0000;
  localparam bit [31:0] CTX_DISABLED = 32'd0;
  localparam bit [31:0] CTX_ACTIVE = 32'd1;
  localparam bit [31:0] CTX_PURGING = 32'd2;
  localparam bit [31:0] CTX_SOFTWARE = 32'd3;
  localparam int IRQ_EVT_LOST = 15;

  // header flit fields
  typedef struct {
    bit [19:0] dst_nid;
    bit [19:0] src_nid;
    bit [2:0]  cls;
    bit        ordered;
    bit [2:0]  opcode;
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [12:0] len;
    bit [11:0] pkt_id;
    bit [3:0]  gen;
  } hdr_t;

  // send command fields
  typedef struct {
    bit [19:0] dst_nid;
    bit [2:0]  cls;
    bit        ordered;
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [2:0]  opcode;
    bit [12:0] len;
    bit [15:0] cookie;
  } send_t;

  // control flit fields
  typedef struct {
    bit       init;
    bit [3:0] init_seq;
    bit       init_ack;
    bit [3:0] init_ack_seq;
    bit [7:0] hint;
    bit [8:0] ret_shared;
    bit [8:0] ret_rsv[M_VCS];
  } ctrl_t;

  // ack flit fields
  typedef struct {
    bit [19:0] dst_nid;
    bit [19:0] src_nid;
    bit [3:0]  count;
    bit [11:0] pkt_id[8];
    bit [3:0]  gen[8];
  } ack_t;

  // receive command fields
  typedef struct {
    bit        repin;
    bit        any_src;
    bit        any_tag;
    bit [15:0] ctx;
    bit [23:0] rank;
    bit [31:0] tag;
    bit [31:0] cookie;
    bit [2:0]  op;
    bit [31:0] mask;
  } rcmd_t;

  // sideband
  typedef struct {
    bit       ctrl;
    bit [1:0] vc;
    bit       head;
    bit       tail;
    bit       pool;
  } side_t;

  function automatic bit [31:0] hdr_crc(bit [255:0] fields);
    bit [31:0] crc;
    bit feedback;
    crc = 32'hFFFF_FFFF;
    for (int i = 255; i >= 0; i--) begin
      feedback = crc[31] ^ fields[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic bit [11:0] flow_hash(bit [19:0] nid, bit [2:0] cls);
    return nid[11:0] ^ {4'b0, nid[19:12]} ^ {cls, 9'b0};
  endfunction

  function automatic int stream_hash(bit [19:0] src_nid, bit [2:0] cls);
    return int'(^{src_nid, cls});
  endfunction

  function automatic bit [10:0] fold(bit [79:0] key);
    bit [10:0] value;
    value = '0;
    for (int i = 0; i < 80; i += 11) begin
      for (int b = 0; b < 11; b++) begin
        if (i + b < 80) value[b] ^= key[i+b];
      end
    end
    return value;
  endfunction

  function automatic bit [255:0] hdr_pack(hdr_t h);
    bit [255:0] v;
    v = '0;
    v[147:128] = h.dst_nid;
    v[127:108] = h.src_nid;
    v[107:105] = h.cls;
    v[104] = h.ordered;
    v[103:101] = h.opcode;
    v[100:85] = h.ctx;
    v[84:61] = h.rank;
    v[60:29] = h.tag;
    v[28:16] = h.len;
    v[15:4] = h.pkt_id;
    v[3:0] = h.gen;
    return v;
  endfunction

  function automatic hdr_t hdr_unpack(bit [255:0] v);
    hdr_t h;
    h.dst_nid = v[147:128];
    h.src_nid = v[127:108];
    h.cls = v[107:105];
    h.ordered = v[104];
    h.opcode = v[103:101];
    h.ctx = v[100:85];
    h.rank = v[84:61];
    h.tag = v[60:29];
    h.len = v[28:16];
    h.pkt_id = v[15:4];
    h.gen = v[3:0];
    return h;
  endfunction

  function automatic bit [511:0] with_crc(bit [255:0] fields);
    bit [511:0] flit;
    flit = '0;
    flit[255:0] = fields;
    flit[287:256] = hdr_crc(fields);
    return flit;
  endfunction

  function automatic bit crc_ok(bit [511:0] flit);
    return flit[287:256] == hdr_crc(flit[255:0]);
  endfunction

  function automatic bit [127:0] send_pack(send_t c);
    bit [127:0] v;
    v[127:108] = c.dst_nid;
    v[107:105] = c.cls;
    v[104] = c.ordered;
    v[103:88] = c.ctx;
    v[87:64] = c.rank;
    v[63:32] = c.tag;
    v[31:29] = c.opcode;
    v[28:16] = c.len;
    v[15:0] = c.cookie;
    return v;
  endfunction

  function automatic bit [255:0] ctrl_pack(ctrl_t c);
    bit [255:0] v;
    v = '0;
    v[53] = c.init;
    v[52:49] = c.init_seq;
    v[48] = c.init_ack;
    v[47:44] = c.init_ack_seq;
    v[43:36] = c.hint;
    v[35:27] = c.ret_shared;
    for (int vc = 0; vc < M_VCS; vc++) v[9*vc+:9] = c.ret_rsv[vc];
    return v;
  endfunction

  function automatic ctrl_t ctrl_unpack(bit [511:0] v);
    ctrl_t c;
    c.init = v[53];
    c.init_seq = v[52:49];
    c.init_ack = v[48];
    c.init_ack_seq = v[47:44];
    c.hint = v[43:36];
    c.ret_shared = v[35:27];
    for (int vc = 0; vc < M_VCS; vc++) c.ret_rsv[vc] = v[9*vc+:9];
    return c;
  endfunction

  function automatic bit [255:0] ack_pack(ack_t a);
    bit [255:0] v;
    v = '0;
    v[171:152] = a.dst_nid;
    v[151:132] = a.src_nid;
    v[131:128] = a.count;
    for (int i = 0; i < 8; i++) begin
      if (i < a.count) v[16*i+:16] = {a.pkt_id[i], a.gen[i]};
    end
    return v;
  endfunction

  function automatic ack_t ack_unpack(bit [255:0] v);
    ack_t a;
    a.dst_nid = v[171:152];
    a.src_nid = v[151:132];
    a.count   = v[131:128];
    for (int i = 0; i < 8; i++) begin
      a.pkt_id[i] = v[16*i+4+:12];
      a.gen[i] = v[16*i+:4];
    end
    return a;
  endfunction

  function automatic bit [255:0] rcmd_pack(rcmd_t r);
    bit [255:0] v;
    v = '0;
    v[159:128] = r.mask;
    v[109] = r.repin;
    v[108] = r.any_src;
    v[107] = r.any_tag;
    v[106:91] = r.ctx;
    v[90:67] = r.rank;
    v[66:35] = r.tag;
    v[34:3] = r.cookie;
    v[2:0] = r.op;
    return v;
  endfunction

  function automatic bit [5:0] side_pack(side_t s);
    return {s.ctrl, s.vc, s.head, s.tail, s.pool};
  endfunction

  function automatic side_t side_unpack(bit [5:0] v);
    side_t s;
    s.ctrl = v[5];
    s.vc   = v[4:3];
    s.head = v[2];
    s.tail = v[1];
    s.pool = v[0];
    return s;
  endfunction

  function automatic int payload_flits(bit [12:0] len);
    return (int'(len) + 63) / 64;
  endfunction

  function automatic int stream_beats(bit [12:0] len);
    return (len == 0) ? 1 : payload_flits(len);
  endfunction

  function automatic bit [63:0] last_keep(bit [12:0] len);
    int bytes;
    bytes = int'(len) % 64;
    if (bytes == 0) return '1;
    return (64'd1 << bytes) - 64'd1;
  endfunction

  function automatic string ev_name(bit [3:0] t);
    case (t)
      EV_ACK: return "ACK";
      EV_TIMEOUT: return "TIMEOUT";
      EV_MATCH: return "MATCH";
      EV_HANDOFF: return "HANDOFF";
      EV_HANDOFF_DONE: return "HANDOFF_DONE";
      EV_DISABLE_DONE: return "DISABLE_DONE";
      EV_RESUME_DONE: return "RESUME_DONE";
      EV_POST_REJECTED: return "POST_REJECTED";
      EV_CANCEL_DONE: return "CANCEL_DONE";
      EV_CANCEL_MISS: return "CANCEL_MISS";
      EV_PORT_DOWN: return "PORT_DOWN";
      EV_PORT_UP: return "PORT_UP";
      EV_ERROR: return "ERROR";
      default: return $sformatf("TYPE%0d", t);
    endcase
  endfunction

  // one packet offered by a host, followed to its delivery and sender outcome
  typedef enum int {
    OUT_NONE,
    OUT_ACK,
    OUT_TIMEOUT,
    OUT_DROP,
    OUT_VOID
  } outcome_e;

  class brg_pkt;
    int serial;
    int src;
    int stream;
    int epoch;
    send_t cmd;
    bit [511:0] beats[$];
    bit [19:0] src_nid;

    // host side
    longint t_accept;
    int flow_seq;
    bit complete;

    // sender port
    bit sent;
    int tx_port;
    int tx_vc;
    longint t_tx;
    bit [11:0] pkt_id;
    bit [3:0] gen;
    longint t_ack_in;

    // receiver side
    bit delivered;
    bit framing;
    int deliver_count;
    int rx_port;
    int rx_vc;
    longint t_rx_head;
    longint t_eject;
    bit ack_flit_seen;
    bit lost_in_fabric;
    bit corrupt;

    // sender outcome
    outcome_e outcome;
    longint t_outcome;
    bit [7:0] drop_code;
    bit len_error_seen;

    // the test expects a timeout (held host, cut by an overrun) or a discard before sending
    bit expect_timeout;
    bit cut;
    bit discarded;

    // expected match result, and the result delivered
    bit [2:0] exp_status;
    bit [31:0] exp_handle;
    bit handle_known;
    bit [2:0] seen_status;
    bit [31:0] seen_handle;

    function new(int serial_number, int source, int stream_index, send_t command);
      serial = serial_number;
      src = source;
      stream = stream_index;
      cmd = command;
      outcome = OUT_NONE;
      rx_port = -1;
      rx_vc = -1;
      tx_port = -1;
    endfunction

    function bit bad();
      return (cmd.opcode != OPC_DATA && cmd.opcode != OPC_MSG) || int'(cmd.len) > M_MAX_LEN;
    endfunction

    function bit [7:0] bad_code();
      if (cmd.opcode != OPC_DATA && cmd.opcode != OPC_MSG) return ERR_BAD_OPCODE;
      return ERR_BAD_LENGTH;
    endfunction

    function bit len_mismatch();
      return !bad() && beats.size() != stream_beats(cmd.len);
    endfunction

    // payload flit i as the receiver must see it: padded with zeros, cut at len
    function bit [511:0] exp_payload(int i);
      if (i < beats.size()) return beats[i];
      return '0;
    endfunction

    function hdr_t exp_hdr();
      hdr_t h;
      h.dst_nid = cmd.dst_nid;
      h.src_nid = src_nid;
      h.cls = cmd.cls;
      h.ordered = cmd.ordered;
      h.opcode = cmd.opcode;
      h.ctx = cmd.ctx;
      h.rank = cmd.rank;
      h.tag = cmd.tag;
      h.len = cmd.len;
      h.pkt_id = pkt_id;
      h.gen = gen;
      return h;
    endfunction

    // header fields that do not depend on the packet ID
    function bit same_fields(hdr_t h);
      return h.dst_nid == cmd.dst_nid && h.src_nid == src_nid && h.cls == cmd.cls &&
          h.ordered == cmd.ordered && h.opcode == cmd.opcode && h.ctx == cmd.ctx &&
          h.rank == cmd.rank && h.tag == cmd.tag && h.len == cmd.len;
    endfunction

    function string describe();
      return $sformatf(
          "pkt#%0d src=%0d s%0d cookie=%h dst=%h cls=%0d ord=%0d op=%0d len=%0d tag=%h",
          serial,
          src,
          stream,
          cmd.cookie,
          cmd.dst_nid,
          cmd.cls,
          cmd.ordered,
          cmd.opcode,
          cmd.len,
          cmd.tag
      );
    endfunction
  endclass

  // a matching event the receiver must raise
  typedef struct {
    bit [3:0]  kind;
    bit [15:0] ctx;
    bit [31:0] cookie;
    bit [3:0]  reason;
    bit [7:0]  code;
    bit [2:0]  op;
  } brg_match_event_t;

  // per-context counters, in window order
  localparam int CC_POSTS = 0;
  localparam int CC_MESSAGES = 1;
  localparam int CC_MATCHED = 2;
  localparam int CC_POST_MATCHED = 3;
  localparam int CC_STORED = 4;
  localparam int CC_NOT_MATCHED = 5;
  localparam int CC_HANDOFFS = 6;
  localparam int CC_CANCELS = 7;
  localparam int CC_REJECTED = 8;
  localparam int CC_COUNT = 9;
  localparam int M_CTX = 256;

  `include "match_model.sv"

  // matching at one receiver, applied in command acceptance and delivery order
  class brg_match_adapter;
    match_model ref_model;
    bit [31:0] model_stamp[int];
    bit [31:0] ctx_count[M_CTX][CC_COUNT];
    string errors[$];

    // With race_after above zero, the commands of a context are held, and a message is
    // applied among the commands taken from race_before cycles before its header arrived
    // to race_after cycles after it, at the first place that gives the result delivered.
    // A held command is applied once no message can still be placed ahead of it.
    typedef struct {
      rcmd_t  r;
      longint t;
    } held_cmd_t;
    int race_before;
    int race_after;
    held_cmd_t held[int][$];
    int race_places[3];

    function new();
      ref_model = new();
      reset();
    endfunction

    function void reset();
      ref_model.reset();
      model_stamp.delete();
      held.delete();
      foreach (ctx_count[c, k]) ctx_count[c][k] = '0;
    endfunction

    function void count(int ctx, int which);
      if (ctx < M_CTX) ctx_count[ctx][which]++;
    endfunction

    // counts the events the reference raised from position first on
    function void count_events(int first);
      for (int i = first; i < ref_model.events.size(); i++) begin
        match_model::event_t e;
        e = ref_model.events[i];
        case (e.kind)
          EV_MATCH: count(int'(e.ctx), CC_POST_MATCHED);
          EV_HANDOFF: count(int'(e.ctx), CC_HANDOFFS);
          EV_POST_REJECTED: count(int'(e.ctx), CC_REJECTED);
          EV_ERROR: if (e.code == ERR_CTX_STATE) count(int'(e.ctx), CC_REJECTED);
          default: ;
        endcase
      end
    endfunction

    function void command(rcmd_t r);
      int first;
      first = ref_model.events.size();
      ref_model.command(rcmd_pack(r));
      if (r.op == RC_POST) count(int'(r.ctx), CC_POSTS);
      if (r.op == RC_CANCEL) count(int'(r.ctx), CC_CANCELS);
      count_events(first);
    endfunction

    // a command as the receive channel takes it, held while races are allowed
    function void take(rcmd_t r, longint t);
      held_cmd_t c;
      if (race_after == 0 || r.op == RC_RESUME_FLOW || int'(r.ctx) >= M_CTX) begin
        command(r);
        return;
      end
      c.r = r;
      c.t = t;
      held[int'(r.ctx)].push_back(c);
    endfunction

    function int held_total();
      int n;
      n = 0;
      foreach (held[c]) n += held[c].size();
      return n;
    endfunction

    // held commands of a context taken up to cycle t
    function void apply_held(int ctx, longint t);
      if (!held.exists(ctx)) return;
      while (held[ctx].size() > 0 && held[ctx][0].t <= t) command(held[ctx].pop_front().r);
    endfunction

    // a message whose header arrived in cycle t_arrive, placed among the held commands;
    // place 0 is ahead of every command it may race, 1 after one of them, 2 after more
    function void message_race(hdr_t h, int serial, longint t_arrive, bit [2:0] seen_status,
                               bit [31:0] seen_handle, output bit [2:0] status,
                               output bit [31:0] handle, output bit handle_known);
      int ctx;
      int racing;
      ctx = int'(h.ctx);
      apply_held(ctx, t_arrive - longint'(race_before) - 1);
      racing = 0;
      if (held.exists(ctx))
        foreach (held[ctx][i]) if (held[ctx][i].t <= t_arrive + longint'(race_after)) racing++;
      for (int k = 0; k <= racing; k++) begin
        match_model saved;
        bit [31:0] saved_count[M_CTX][CC_COUNT];
        bit [31:0] saved_stamp[int];
        saved = new ref_model;
        saved_count = ctx_count;
        saved_stamp = model_stamp;
        message(h, serial, status, handle, handle_known);
        if (k == racing ||
            (status == seen_status && (status == ST_UNEXPECTED || handle == seen_handle))) begin
          if (racing > 0 && k < 2) race_places[k]++;
          else if (racing > 0) race_places[2]++;
          return;
        end
        ref_model   = saved;
        ctx_count   = saved_count;
        model_stamp = saved_stamp;
        command(held[ctx].pop_front().r);
      end
    endfunction

    function void message(hdr_t h, int serial, output bit [2:0] status, output bit [31:0] handle,
                          output bit handle_known);
      match_model::result_t result;
      int first;
      first  = ref_model.events.size();
      result = ref_model.message(int'(h.ctx), h.rank, h.tag);
      ref_model.delivered(int'(h.ctx));
      status = result.status;
      handle = result.handle;
      handle_known = (status != ST_UNEXPECTED);
      if (status == ST_UNEXPECTED) model_stamp[serial] = result.handle;
      count(int'(h.ctx), CC_MESSAGES);
      case (status)
        ST_MATCHED: count(int'(h.ctx), CC_MATCHED);
        ST_UNEXPECTED: count(int'(h.ctx), CC_STORED);
        ST_NOT_MATCHED: count(int'(h.ctx), CC_NOT_MATCHED);
        default: ;
      endcase
      count_events(first);
    endfunction

    function void bind_stamp(int serial, bit [31:0] stamp);
      string problem;
      if (model_stamp.exists(serial)) begin
        problem = ref_model.check_stamp(model_stamp[serial], stamp);
        if (problem != "") errors.push_back(problem);
      end
    endfunction

    // next MATCH event the receiver must raise: post cookie and the serial of the header
    function bit next_match(output bit [31:0] cookie, output int serial, input int ctx = -1);
      foreach (ref_model.events[i]) begin
        match_model::event_t ev;
        ev = ref_model.events[i];
        if (ev.kind != EV_MATCH) continue;
        if (ctx >= 0 && int'(ev.ctx) != ctx) continue;
        ref_model.events.delete(i);
        cookie = ev.cookie;
        serial = -1;
        foreach (model_stamp[k]) if (model_stamp[k] == ev.stamp) serial = k;
        return 1;
      end
      return 0;
    endfunction

    // kinds paired one to one with the events the receiver raises
    static function bit paired(bit [3:0] kind);
      return kind inside {EV_HANDOFF, EV_HANDOFF_DONE, EV_DISABLE_DONE, EV_RESUME_DONE,
                          EV_POST_REJECTED, EV_CANCEL_DONE, EV_CANCEL_MISS, EV_ERROR};
    endfunction

    // oldest expected event of one kind, of the context when ctx is 0 or above
    function bit next_event(bit [3:0] kind, int ctx, output brg_match_event_t e);
      foreach (ref_model.events[i]) begin
        if (ref_model.events[i].kind != kind) continue;
        if (ctx >= 0 && int'(ref_model.events[i].ctx) != ctx) continue;
        e.kind = kind;
        e.ctx = ref_model.events[i].ctx;
        e.cookie = ref_model.events[i].cookie;
        e.reason = ref_model.events[i].reason;
        e.code = ref_model.events[i].code;
        e.op = ref_model.events[i].op;
        ref_model.events.delete(i);
        return 1;
      end
      return 0;
    endfunction
  endclass

  `include "brg_class_model.svh"

endpackage
