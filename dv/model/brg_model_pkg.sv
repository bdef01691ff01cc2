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

  function automatic bit [127:0] rcmd_pack(rcmd_t r);
    bit [127:0] v;
    v = '0;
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
    longint t_tx;
    bit [11:0] pkt_id;
    bit [3:0] gen;

    // receiver side
    bit delivered;
    bit framing;
    int deliver_count;
    int rx_port;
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

    // expected match result
    bit [2:0] exp_status;
    bit [31:0] exp_handle;
    bit handle_known;

    function new(int serial_number, int source, int stream_index, send_t command);
      serial = serial_number;
      src = source;
      stream = stream_index;
      cmd = command;
      outcome = OUT_NONE;
      rx_port = -1;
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

  // a matching event the receiver must raise (POST_REJECTED, HANDOFF)
  typedef struct {
    bit [3:0]  kind;
    bit [15:0] ctx;
    bit [31:0] cookie;
    bit [3:0]  reason;
  } brg_match_event_t;

  // exact and wildcard matching at one receiver, as seen in delivery order, with the
  // chain limit (the store-full hand-offs are not modelled)
  class brg_match_ref;
    typedef struct {
      bit [15:0] ctx;
      bit [23:0] rank;
      bit [31:0] tag;
      bit        any_src;
      bit        any_tag;
      bit [31:0] cookie;
    } post_t;

    typedef struct {
      bit [15:0] ctx;
      bit [23:0] rank;
      bit [31:0] tag;
      int        serial;
      bit [31:0] stamp;
      bit        stamp_known;
    } unexp_t;

    typedef struct {
      bit [31:0] cookie;
      int        serial;
      bit [15:0] ctx;
    } match_t;

    bit enabled[256];
    bit handed_off[256];
    post_t posts[$];
    unexp_t unexp[$];
    match_t pending_matches[$];
    brg_match_event_t expected[$];

    // index keys, and the chain length each one reaches
    static function bit [10:0] post_bin(bit [15:0] ctx, bit [23:0] rank, bit any_src,
                                        bit [31:0] tag, bit any_tag);
      if (any_src && any_tag) return fold({8'h3c, 56'h0, ctx});
      if (any_src) return fold({8'h5a, 24'h0, ctx, tag});
      if (any_tag) return fold({8'ha5, 32'h0, ctx, rank});
      return fold({8'h00, ctx, rank, tag});
    endfunction

    function int posted_chain(bit any_src, bit any_tag, bit [10:0] bin);
      int n;
      n = 0;
      foreach (posts[i])
      if (posts[i].any_src == any_src && posts[i].any_tag == any_tag && post_bin(
              posts[i].ctx, posts[i].rank, any_src, posts[i].tag, any_tag
          ) == bin)
        n++;
      return n;
    endfunction

    // index 0 exact, 1 ANY_SOURCE, 2 ANY_TAG
    static function bit [10:0] unexp_bin(int index, bit [15:0] ctx, bit [23:0] rank,
                                         bit [31:0] tag);
      return post_bin(ctx, rank, index == 1, tag, index == 2);
    endfunction

    function int unexp_chain(int index, bit [10:0] bin);
      int n;
      n = 0;
      foreach (unexp[i])
      if (unexp_bin(index, unexp[i].ctx, unexp[i].rank, unexp[i].tag) == bin) n++;
      return n;
    endfunction

    function void expect_event(bit [3:0] kind, bit [15:0] ctx, bit [31:0] cookie, bit [3:0] reason);
      brg_match_event_t e;
      e.kind = kind;
      e.ctx = ctx;
      e.cookie = cookie;
      e.reason = reason;
      expected.push_back(e);
    endfunction

    function void reset();
      foreach (enabled[i]) enabled[i] = 0;
      foreach (handed_off[i]) handed_off[i] = 0;
      expected.delete();
      posts.delete();
      unexp.delete();
      pending_matches.delete();
    endfunction

    function void ctx_enable(bit [15:0] ctx);
      if (ctx < 256) enabled[ctx[7:0]] = 1;
    endfunction

    function void ctx_disable(bit [15:0] ctx);
      if (ctx >= 256) return;
      enabled[ctx[7:0]] = 0;
      handed_off[ctx[7:0]] = 0;
      for (int i = posts.size() - 1; i >= 0; i--) if (posts[i].ctx == ctx) posts.delete(i);
      for (int i = unexp.size() - 1; i >= 0; i--) if (unexp[i].ctx == ctx) unexp.delete(i);
    endfunction

    function void message(bit [15:0] ctx, bit [23:0] rank, bit [31:0] tag, int serial,
                          output bit [2:0] status, output bit [31:0] handle,
                          output bit handle_known);
      unexp_t u;
      handle = '0;
      handle_known = 1;
      if (ctx >= 256 || !enabled[ctx[7:0]]) begin
        status = ST_NOT_MATCHED;
        return;
      end
      if (handed_off[ctx[7:0]]) begin
        status = ST_HANDED_OFF;
        return;
      end
      foreach (posts[i]) begin
        if (posts[i].ctx == ctx && (posts[i].any_src || posts[i].rank == rank) &&
            (posts[i].any_tag || posts[i].tag == tag)) begin
          status = ST_MATCHED;
          handle = posts[i].cookie;
          posts.delete(i);
          return;
        end
      end
      for (int index = 0; index < 3; index++) begin
        if (unexp_chain(index, unexp_bin(index, ctx, rank, tag)) >= 16) begin
          handed_off[ctx[7:0]] = 1;
          expect_event(4'd3, ctx, 0, 4'd1);
          status = ST_HANDED_OFF;
          return;
        end
      end
      status = ST_UNEXPECTED;
      handle_known = 0;
      u.ctx = ctx;
      u.rank = rank;
      u.tag = tag;
      u.serial = serial;
      u.stamp = '0;
      u.stamp_known = 0;
      unexp.push_back(u);
    endfunction

    function void bind_stamp(int serial, bit [31:0] stamp);
      foreach (unexp[i]) begin
        if (unexp[i].serial == serial) begin
          unexp[i].stamp = stamp;
          unexp[i].stamp_known = 1;
        end
      end
    endfunction

    // returns 1 when the post takes a stored header; its MATCH event is queued
    function bit post(bit [15:0] ctx, bit [23:0] rank, bit any_src, bit [31:0] tag, bit any_tag,
                      bit [31:0] cookie);
      post_t  p;
      match_t m;
      if (ctx >= 256 || !enabled[ctx[7:0]]) return 0;
      if (handed_off[ctx[7:0]]) begin
        expect_event(4'd7, ctx, cookie, 0);
        return 0;
      end
      foreach (unexp[i]) begin
        if (unexp[i].ctx == ctx && (any_src || unexp[i].rank == rank) &&
            (any_tag || unexp[i].tag == tag)) begin
          m.cookie = cookie;
          m.serial = unexp[i].serial;
          m.ctx = ctx;
          pending_matches.push_back(m);
          unexp.delete(i);
          return 1;
        end
      end
      if (posted_chain(any_src, any_tag, post_bin(ctx, rank, any_src, tag, any_tag)) >= 16) begin
        handed_off[ctx[7:0]] = 1;
        expect_event(4'd7, ctx, cookie, 0);
        expect_event(4'd3, ctx, 0, 4'd1);
        return 0;
      end
      p.ctx = ctx;
      p.rank = rank;
      p.tag = tag;
      p.any_src = any_src;
      p.any_tag = any_tag;
      p.cookie = cookie;
      posts.push_back(p);
      return 0;
    endfunction
  endclass

`ifdef BRG_TOP_MATCH_MODEL
  `include "match_model.sv"
`endif

  // matching seen through one adapter, so another reference can replace the own one
  class brg_match_adapter;
    brg_match_ref own;
    string errors[$];
`ifdef BRG_TOP_MATCH_MODEL
    match_model ref_model;
    bit [31:0] model_stamp[int];
`endif

    function new();
      own = new();
`ifdef BRG_TOP_MATCH_MODEL
      ref_model = new();
`endif
    endfunction

    function void reset();
      own.reset();
`ifdef BRG_TOP_MATCH_MODEL
      ref_model.reset();
      model_stamp.delete();
`endif
    endfunction

    function void command(rcmd_t r);
`ifdef BRG_TOP_MATCH_MODEL
      ref_model.command(rcmd_pack(r));
`else
      case (r.op)
        RC_CTX_ENABLE: own.ctx_enable(r.ctx);
        RC_CTX_DISABLE: own.ctx_disable(r.ctx);
        RC_POST: void'(own.post(r.ctx, r.rank, r.any_src, r.tag, r.any_tag, r.cookie));
        default: ;
      endcase
`endif
    endfunction

    function void message(hdr_t h, int serial, output bit [2:0] status, output bit [31:0] handle,
                          output bit handle_known);
`ifdef BRG_TOP_MATCH_MODEL
      match_model::result_t result;
      result = ref_model.message(h.ctx, h.rank, h.tag);
      ref_model.delivered(h.ctx);
      status = result.status;
      handle = result.handle;
      handle_known = (status != ST_UNEXPECTED);
      if (status == ST_UNEXPECTED) model_stamp[serial] = result.handle;
`else
      own.message(h.ctx, h.rank, h.tag, serial, status, handle, handle_known);
`endif
    endfunction

    function void bind_stamp(int serial, bit [31:0] stamp);
`ifdef BRG_TOP_MATCH_MODEL
      string problem;
      if (model_stamp.exists(serial)) begin
        problem = ref_model.check_stamp(model_stamp[serial], stamp);
        if (problem != "") errors.push_back(problem);
      end
`else
      own.bind_stamp(serial, stamp);
`endif
    endfunction

    // next MATCH event the receiver must raise: post cookie and the serial of the header
    function bit next_match(output bit [31:0] cookie, output int serial);
`ifdef BRG_TOP_MATCH_MODEL
      foreach (ref_model.events[i]) begin
        match_model::event_t ev;
        ev = ref_model.events[i];
        if (ev.kind != EV_MATCH) continue;
        ref_model.events.delete(i);
        cookie = ev.cookie;
        serial = -1;
        foreach (model_stamp[k]) if (model_stamp[k] == ev.stamp) serial = k;
        return 1;
      end
      return 0;
`else
      if (own.pending_matches.size() == 0) return 0;
      cookie = own.pending_matches[0].cookie;
      serial = own.pending_matches[0].serial;
      void'(own.pending_matches.pop_front());
      return 1;
`endif
    endfunction

    // next expected event of one kind (POST_REJECTED or HANDOFF)
    function bit next_event(bit [3:0] kind, output brg_match_event_t e);
`ifdef BRG_TOP_MATCH_MODEL
      foreach (ref_model.events[i]) begin
        if (ref_model.events[i].kind != kind) continue;
        e.kind = kind;
        e.ctx = ref_model.events[i].ctx;
        e.cookie = ref_model.events[i].cookie;
        e.reason = ref_model.events[i].reason;
        ref_model.events.delete(i);
        return 1;
      end
      return 0;
`else
      foreach (own.expected[i]) begin
        if (own.expected[i].kind != kind) continue;
        e = own.expected[i];
        own.expected.delete(i);
        return 1;
      end
      return 0;
`endif
    endfunction

    function int expected_left();
`ifdef BRG_TOP_MATCH_MODEL
      int n;
      n = 0;
      foreach (ref_model.events[i])
      if (ref_model.events[i].kind == EV_POST_REJECTED || ref_model.events[i].kind == EV_HANDOFF)
        n++;
      return n;
`else
      return own.expected.size();
`endif
    endfunction
  endclass

endpackage
