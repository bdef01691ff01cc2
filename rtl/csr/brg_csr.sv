module brg_csr
  import brg_pkg::*;
#(
    parameter int NUM_PORTS   = brg_pkg::NUM_PORTS,
    parameter int NUM_STREAMS = brg_pkg::NUM_STREAMS,
    parameter int NUM_EVT_SRC = 3 + brg_pkg::NUM_PORTS,
    parameter int NUM_INIT    = 4,
    parameter int EVT_DEPTH   = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // AXI4-Lite
    input  logic                            i_axil_awvalid,
    output logic                            o_axil_awready,
    input  logic [                    15:0] i_axil_awaddr,
    input  logic                            i_axil_wvalid,
    output logic                            o_axil_wready,
    input  logic [                    31:0] i_axil_wdata,
    input  logic [                     3:0] i_axil_wstrb,
    output logic                            o_axil_bvalid,
    input  logic                            i_axil_bready,
    output logic [                     1:0] o_axil_bresp,
    input  logic                            i_axil_arvalid,
    output logic                            o_axil_arready,
    input  logic [                    15:0] i_axil_araddr,
    output logic                            o_axil_rvalid,
    input  logic                            i_axil_rready,
    output logic [                    31:0] o_axil_rdata,
    output logic [                     1:0] o_axil_rresp,
    // configuration and run
    output cfg_t                            o_cfg,
    input  logic [            NUM_INIT-1:0] i_init_done,
    output logic                            o_run,
    output logic [           NUM_PORTS-1:0] o_port_now,
    output logic [           NUM_PORTS-1:0] o_port_live,
    // class map writes and ordered counts (brg_host_tx)
    output logic                            o_class_wr_valid,
    output logic [         NUM_CLASSES-1:0] o_class_wr_map,
    input  logic                            i_class_wr_done,
    input  logic [         NUM_CLASSES-1:0] i_class_wr_refused,
    input  logic [         NUM_CLASSES-1:0] i_class_map,
    input  logic [         NUM_CLASSES-1:0][ORD_COUNT_W-1:0] i_ord_count,
    // events
    input  logic [         NUM_EVT_SRC-1:0] i_evt_valid,
    input  evt_t [         NUM_EVT_SRC-1:0] i_evt,
    output logic [         NUM_EVT_SRC-1:0] o_evt_ready,
    output logic                            o_evt_tvalid,
    input  logic                            i_evt_tready,
    output logic [               EVT_W-1:0] o_evt_tdata,
    output logic                            o_irq,
    // status and counters
    input  logic [           NUM_PORTS-1:0] i_link_up,
    input  logic [           NUM_PORTS-1:0] i_cr_ready,
    input  logic [              PKT_ID_W:0] i_ids_free,
    input  logic                            i_stale_ack,
    input  logic [                    13:0] i_posted_free,
    input  logic [                    13:0] i_unexp_free,
    input  ing_cnt_t [       NUM_PORTS-1:0] i_ing_cnt,
    input  egr_cnt_t [       NUM_PORTS-1:0] i_egr_cnt,
    // per-context counters and context read
    input  logic                            i_ctx_cnt_valid,
    input  ctx_cnt_t                        i_ctx_cnt,
    input  logic [         NUM_STREAMS-1:0] i_mdlv_valid,
    input  mdlv_t [        NUM_STREAMS-1:0] i_mdlv,
    output logic                            o_ctx_peek_valid,
    output logic [           CTX_IDX_W-1:0] o_ctx_peek_ctx,
    input  logic                            i_ctx_peek_done,
    input  ctx_peek_t                       i_ctx_peek
);

  localparam logic [31:0] ID_VALUE = 32'h4252_4754;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam int NUM_CNT = 11;
  localparam int NUM_EVT_TYPES = 13;
  localparam logic [15:0] EVT_MASK = 16'((1 << NUM_EVT_TYPES) - 1);
  localparam int IRQ_EVT_LOST = 15;
  localparam logic [15:0] IRQ_MASK = EVT_MASK | (16'd1 << IRQ_EVT_LOST);
  localparam int CNT_IDX_W = $clog2(NUM_CTX_CNT);
  localparam int CTX_CLEAR_BIT = 31;
  localparam int NUM_ARB = NUM_EVT_SRC + 2;
  localparam int ARB_PORT = NUM_EVT_SRC;
  localparam int ARB_CLASS = NUM_EVT_SRC + 1;
  localparam int ARB_W = (NUM_ARB > 1) ? $clog2(NUM_ARB) : 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int PORT_PEND_W = 4;
  localparam logic [PORT_PEND_W-1:0] PORT_PEND_MAX = '1;
  localparam int CNT_EVT_LOST = 10;

  // register offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CONTROL = 16'h0008;
  localparam logic [15:0] A_LOCAL_NID = 16'h000C;
  localparam logic [15:0] A_CLASS_VC = 16'h0010;
  localparam logic [15:0] A_ADAPT_WEIGHT = 16'h0014;
  localparam logic [15:0] A_PORT_ENABLE = 16'h0018;
  localparam logic [15:0] A_PORT_STATUS = 16'h001C;
  localparam logic [15:0] A_TIMEOUT = 16'h0020;
  localparam logic [15:0] A_QUIET = 16'h0024;
  localparam logic [15:0] A_ACK_TIMER = 16'h0028;
  localparam logic [15:0] A_EVENT_ENABLE = 16'h002C;
  localparam logic [15:0] A_IRQ_CAUSE = 16'h0030;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] A_ID_STATUS = 16'h0038;
  localparam logic [15:0] A_STORE_STATUS = 16'h003C;
  localparam logic [15:0] A_STALE_ACK = 16'h0040;
  localparam logic [15:0] A_CLASS_BUSY = 16'h0044;
  localparam logic [15:0] A_ORD_COUNT = 16'h0080;
  localparam logic [15:0] A_PORT_BASE = 16'h0100;
  localparam logic [15:0] A_ERR_COUNT = 16'h0200;
  localparam logic [15:0] A_ERR_LAST = 16'h0210;
  localparam logic [15:0] A_CTX_SELECT = 16'h0300;
  localparam logic [15:0] A_CTX_STATE = 16'h0304;
  localparam logic [15:0] A_CTX_NEXT_SEQ = 16'h0308;
  localparam logic [15:0] A_CTX_CNT = 16'h0320;

  // reset values
  localparam logic [31:0] R_ADAPT_WEIGHT = 32'h0000_0201;
  localparam logic [31:0] R_TIMEOUT = 32'h0000_0800;
  localparam logic [31:0] R_QUIET = 32'h0000_0800;
  localparam logic [31:0] R_ACK_TIMER = 32'h0000_0040;
  localparam logic [31:0] R_EVENT_ENABLE = 32'h0000_1FFF;

  // run after every init sweep
  logic run_r;
  logic ctx_init_done;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (&i_init_done && ctx_init_done) begin
      run_r <= 1'b1;
    end
  end
  assign o_run = run_r;

  // register file
  logic                   enable_r;
  logic [NID_W-1:0]       local_nid_r;
  logic [11:0]            weight_r;
  logic [NUM_PORTS-1:0]   port_enable_r;
  logic [TIMER_W-1:0]     timeout_r;
  logic [TIMER_W-1:0]     quiet_r;
  logic [TIMER_W-1:0]     ack_timer_r;
  logic [15:0]            evt_enable_r;
  logic [15:0]            irq_cause_r;
  logic [15:0]            irq_cause_nxt;
  logic [15:0]            irq_enable_r;
  logic [31:0]            err_count_r;
  logic [EVT_W-1:0]       err_last_r;
  logic [CTX_IDX_W-1:0]   ctx_sel_r;

  // write channel: address and data taken together
  logic        wr_fire;
  logic [15:0] wr_addr;
  logic [31:0] wr_mask;
  logic [31:0] wr_data;
  logic        wr_hit;
  logic        bvalid_r;
  logic [1:0]  bresp_r;

  // class map writes, decided in host injection
  logic                                    class_wr;
  logic                                    class_req_r;
  logic [NUM_CLASSES-1:0]                  class_req_map_r;
  logic                                    class_wait_r;
  logic                                    class_done_r;
  logic [NUM_CLASSES-1:0]                  class_refused_r;
  logic [NUM_CLASSES-1:0]                  class_map_r;
  logic [NUM_CLASSES-1:0][ORD_COUNT_W-1:0] ord_count_r;
  logic [NUM_CLASSES-1:0]                  class_busy;
  logic                                    class_evt_valid_r;
  logic [NUM_CLASSES-1:0]                  class_evt_mask_r;
  logic                                    class_evt_take;
  evt_t                                    class_evt;
  evt_error_t                              class_evt_body;

  // Only one class map write is open at a time, and the next one waits until
  // the refusal event of the last one has been taken, so that none is lost.
  assign class_wr = (wr_addr == A_CLASS_VC);
  assign wr_fire = run_r && i_axil_awvalid && i_axil_wvalid && !bvalid_r && !class_wait_r &&
      !(class_wr && class_evt_valid_r);
  assign o_axil_awready = wr_fire;
  assign o_axil_wready = wr_fire;
  // byte offset bits ignored, accesses are word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] wr_byte_unused;
  logic [1:0] rd_byte_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign wr_byte_unused = i_axil_awaddr[1:0];
  assign rd_byte_unused = i_axil_araddr[1:0];
  assign wr_addr = {i_axil_awaddr[15:2], 2'b00};
  assign wr_data = i_axil_wdata;
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{i_axil_wstrb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] mask,
                                        input logic [31:0] data);
    merge = (old & ~mask) | (data & mask);
  endfunction

  always_comb begin
    case (wr_addr)
      A_ID, A_VERSION, A_CONTROL, A_LOCAL_NID, A_CLASS_VC, A_ADAPT_WEIGHT, A_PORT_ENABLE,
      A_PORT_STATUS, A_TIMEOUT, A_QUIET, A_ACK_TIMER, A_EVENT_ENABLE, A_IRQ_CAUSE,
      A_IRQ_ENABLE, A_ID_STATUS, A_STORE_STATUS, A_STALE_ACK, A_CLASS_BUSY, A_ERR_COUNT,
      A_CTX_SELECT, A_CTX_STATE, A_CTX_NEXT_SEQ:
      wr_hit = 1'b1;
      default:
      wr_hit = port_space(wr_addr) || err_last_space(wr_addr) || ctx_cnt_space(wr_addr) ||
          ord_space(wr_addr);
    endcase
  end

  function automatic logic port_space(input logic [15:0] addr);
    port_space = (addr >= A_PORT_BASE) && (addr < A_PORT_BASE + 16'(NUM_PORTS * 64)) &&
        (addr[5:0] < 6'(NUM_CNT * 4));
  endfunction

  function automatic logic err_last_space(input logic [15:0] addr);
    err_last_space = (addr >= A_ERR_LAST) && (addr < A_ERR_LAST + 16'd16);
  endfunction

  function automatic logic ord_space(input logic [15:0] addr);
    ord_space = (addr >= A_ORD_COUNT) && (addr < A_ORD_COUNT + 16'(NUM_CLASSES * 4));
  endfunction

  function automatic logic ctx_cnt_space(input logic [15:0] addr);
    ctx_cnt_space = (addr >= A_CTX_CNT) && (addr < A_CTX_CNT + 16'(NUM_CTX_CNT * 4));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      local_nid_r   <= '0;
      weight_r      <= R_ADAPT_WEIGHT[11:0];
      port_enable_r <= '1;
      timeout_r     <= R_TIMEOUT[TIMER_W-1:0];
      quiet_r       <= R_QUIET[TIMER_W-1:0];
      ack_timer_r   <= R_ACK_TIMER[TIMER_W-1:0];
      evt_enable_r  <= R_EVENT_ENABLE[15:0];
      irq_enable_r  <= '0;
      ctx_sel_r     <= '0;
    end else if (wr_fire) begin
      case (wr_addr)
        A_CONTROL: enable_r <= merge({31'b0, enable_r}, wr_mask, wr_data)[0];
        A_LOCAL_NID: local_nid_r <= merge(32'(local_nid_r), wr_mask, wr_data)[NID_W-1:0];
        A_ADAPT_WEIGHT: weight_r <= merge(32'(weight_r), wr_mask, wr_data)[11:0];
        A_PORT_ENABLE: port_enable_r <= merge(32'(port_enable_r), wr_mask, wr_data)[NUM_PORTS-1:0];
        A_TIMEOUT: timeout_r <= merge(32'(timeout_r), wr_mask, wr_data)[TIMER_W-1:0];
        A_QUIET: quiet_r <= merge(32'(quiet_r), wr_mask, wr_data)[TIMER_W-1:0];
        A_ACK_TIMER: ack_timer_r <= merge(32'(ack_timer_r), wr_mask, wr_data)[TIMER_W-1:0];
        A_EVENT_ENABLE: evt_enable_r <= merge(32'(evt_enable_r), wr_mask, wr_data)[15:0] & EVT_MASK;
        A_IRQ_ENABLE: irq_enable_r <= merge(32'(irq_enable_r), wr_mask, wr_data)[15:0] & IRQ_MASK;
        A_CTX_SELECT: ctx_sel_r <= merge(32'(ctx_sel_r), wr_mask, wr_data)[CTX_IDX_W-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
    end else if (wr_fire && !class_wr) begin
      bvalid_r <= 1'b1;
      bresp_r  <= wr_hit ? RESP_OKAY : RESP_SLVERR;
    end else if (class_done_r) begin
      bvalid_r <= 1'b1;
      bresp_r  <= RESP_OKAY;
    end else if (i_axil_bready) begin
      bvalid_r <= 1'b0;
    end
  end
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;

  // The answer is registered here together with the map and the counts that
  // it follows, so a read after the response returns the state after the write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_req_r       <= 1'b0;
      class_wait_r      <= 1'b0;
      class_done_r      <= 1'b0;
      class_refused_r   <= '0;
      class_map_r       <= CLASS_VC_RESET;
      ord_count_r       <= '0;
      class_evt_valid_r <= 1'b0;
    end else begin
      class_req_r     <= wr_fire && class_wr;
      class_done_r    <= i_class_wr_done;
      class_refused_r <= i_class_wr_refused;
      class_map_r     <= i_class_map;
      ord_count_r     <= i_ord_count;
      if (wr_fire && class_wr) begin
        class_wait_r <= 1'b1;
      end else if (class_done_r) begin
        class_wait_r <= 1'b0;
      end
      if (class_done_r && class_refused_r != '0) begin
        class_evt_valid_r <= 1'b1;
      end else if (class_evt_take) begin
        class_evt_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire && class_wr) begin
      class_req_map_r <= merge(32'(class_map_r), wr_mask, wr_data)[NUM_CLASSES-1:0];
    end
    if (class_done_r) begin
      class_evt_mask_r <= class_refused_r;
    end
  end

  assign o_class_wr_valid = class_req_r;
  assign o_class_wr_map   = class_req_map_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_busy[c] = ord_count_r[c] != '0;
    end
  end

  always_comb begin
    class_evt_body        = '0;
    class_evt_body.detail = 32'(class_evt_mask_r);
    class_evt_body.source = EVT_SOURCE_CSR;
    class_evt_body.code   = ERR_CLASS_VC_BUSY;
    class_evt.kind        = EVT_ERROR;
    class_evt.body        = class_evt_body;
  end

  assign o_cfg = '{
          enable: enable_r,
          local_nid: local_nid_r,
          weight_queue: weight_r[3:0],
          weight_credit: weight_r[7:4],
          weight_hint: weight_r[11:8],
          port_enable: port_enable_r,
          timeout: timeout_r,
          quiet: quiet_r,
          ack_timer: ack_timer_r,
          evt_enable: evt_enable_r
      };

  // Live ports: link up, block enabled and sweep done. The egress gates its
  // output valid with the state of this cycle, and every user of the link
  // state acts on it registered once, here or in the same edge.
  logic [NUM_PORTS-1:0] port_now;
  logic [NUM_PORTS-1:0] port_live_r;
  assign port_now = i_link_up & {NUM_PORTS{enable_r && run_r}};
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_live_r <= '0;
    end else begin
      port_live_r <= port_now;
    end
  end
  assign o_port_now  = port_now;
  assign o_port_live = port_live_r;

  // Port up and down events. Each port keeps the level of its last event and
  // the count of link changes not yet taken, which alternate from that level.
  // A change while PORT_PEND_MAX wait cancels the last waiting one, and both
  // events count in the port's EVT_LOST.
  logic [NUM_PORTS-1:0]                  port_rep_r;
  logic [NUM_PORTS-1:0][PORT_PEND_W-1:0] port_pend_r;
  logic [NUM_PORTS-1:0][PORT_PEND_W-1:0] port_pend_nxt;
  logic [NUM_PORTS-1:0]                  port_edge;
  logic [NUM_PORTS-1:0]                  port_lost;
  logic [NUM_PORTS-1:0]                  port_take;
  logic [NUM_PORTS-1:0]                  port_wait;
  logic [NUM_PORTS-1:0]                  port_grant;
  logic                                  port_pick_take;
  logic                                  port_evt_valid;
  logic [PORT_W-1:0]                     port_evt_idx;
  evt_t                                  port_evt;
  evt_port_t                             port_body;

  assign port_edge = port_now ^ port_live_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_lost[p] = 1'b0;
      port_pend_nxt[p] = port_pend_r[p];
      if (port_edge[p] && !port_take[p]) begin
        if (port_pend_r[p] == PORT_PEND_MAX) begin
          port_pend_nxt[p] = PORT_PEND_MAX - 1'b1;
          port_lost[p] = 1'b1;
        end else begin
          port_pend_nxt[p] = port_pend_r[p] + 1'b1;
        end
      end else if (!port_edge[p] && port_take[p]) begin
        port_pend_nxt[p] = port_pend_r[p] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rep_r  <= '0;
      port_pend_r <= '0;
    end else begin
      port_rep_r  <= port_rep_r ^ port_take;
      port_pend_r <= port_pend_nxt;
    end
  end

  // ports with changes waiting take turns
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_wait[p] = port_pend_r[p] != '0;
    end
  end

  brg_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (port_wait),
      .i_take     (port_pick_take),
      .o_grant    (port_grant),
      .o_grant_idx(port_evt_idx),
      .o_valid    (port_evt_valid)
  );

  always_comb begin
    port_body      = '0;
    port_body.port = port_evt_idx;
    port_evt.kind  = port_rep_r[port_evt_idx] ? EVT_PORT_DOWN : EVT_PORT_UP;
    port_evt.body  = port_body;
  end

  // event merge
  logic [NUM_ARB-1:0] arb_req;
  logic [NUM_ARB-1:0] arb_grant;
  // index and count unused, the one-hot grant and ready are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ARB_W-1:0]   arb_idx;
  logic               arb_valid;
  evt_t               arb_evt;
  logic               fifo_ready;
  logic               evt_take;
  logic               evt_keep;
  logic               fifo_push;
  logic [$clog2(EVT_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign arb_req = {class_evt_valid_r, port_evt_valid, i_evt_valid};
  assign evt_take = arb_valid && fifo_ready;

  brg_rr_arb #(
      .N(NUM_ARB)
  ) u_evt_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_take     (evt_take),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  always_comb begin
    arb_evt = port_evt;
    for (int s = 0; s < NUM_EVT_SRC; s++) begin
      if (arb_grant[s]) begin
        arb_evt = i_evt[s];
      end
    end
    if (arb_grant[ARB_CLASS]) begin
      arb_evt = class_evt;
    end
  end

  assign o_evt_ready = arb_grant[NUM_EVT_SRC-1:0] & {NUM_EVT_SRC{fifo_ready}};
  assign port_pick_take = evt_take && arb_grant[ARB_PORT];
  assign port_take = port_grant & {NUM_PORTS{port_pick_take}};
  assign class_evt_take = evt_take && arb_grant[ARB_CLASS];

  // disabled event types are taken from the source and dropped
  assign evt_keep  = evt_enable_r[arb_evt.kind];
  assign fifo_push = evt_take && evt_keep;

  brg_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_ready),
      .i_push_data (arb_evt),
      .o_pop_valid (o_evt_tvalid),
      .i_pop_ready (i_evt_tready),
      .o_pop_data  (o_evt_tdata),
      .o_count     (fifo_count)
  );

  // interrupt cause, set wins over clear
  always_comb begin
    irq_cause_nxt = irq_cause_r;
    if (wr_fire && wr_addr == A_IRQ_CAUSE) begin
      irq_cause_nxt = irq_cause_nxt & ~(wr_data[15:0] & wr_mask[15:0]);
    end
    if (fifo_push) begin
      irq_cause_nxt[arb_evt.kind] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_ing_cnt[p].evt_lost || port_lost[p]) begin
        irq_cause_nxt[IRQ_EVT_LOST] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_cause_r <= '0;
    end else begin
      irq_cause_r <= irq_cause_nxt;
    end
  end

  logic irq_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_cause_r & irq_enable_r);
    end
  end
  assign o_irq = irq_r;

  // stale acks
  logic [31:0] stale_ack_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_ack_r <= '0;
    end else if (i_stale_ack) begin
      stale_ack_r <= stale_ack_r + 1'b1;
    end
  end

  // error log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r <= '0;
      err_last_r  <= '0;
    end else if (fifo_push && arb_evt.kind == EVT_ERROR) begin
      err_count_r <= err_count_r + 1'b1;
      err_last_r  <= arb_evt;
    end
  end

  // port counters
  logic [NUM_PORTS-1:0][NUM_CNT-1:0][31:0] cnt_r;
  logic [NUM_PORTS-1:0][NUM_CNT-1:0]       cnt_inc;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cnt_inc[p] = {
        i_ing_cnt[p].evt_lost,
        i_egr_cnt[p].discard,
        i_egr_cnt[p].tx_ctrl,
        i_egr_cnt[p].tx_ack,
        i_egr_cnt[p].tx_pkt,
        i_ing_cnt[p].framing,
        i_ing_cnt[p].overrun,
        i_ing_cnt[p].nid_err,
        i_ing_cnt[p].crc_err,
        i_ing_cnt[p].rx_ack,
        i_ing_cnt[p].rx_pkt
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CNT; c++) begin
          if (cnt_inc[p][c]) begin
            cnt_r[p][c] <= cnt_r[p][c] + 1'b1;
          end
        end
        // a cancelled link change loses two port events
        if (port_lost[p]) begin
          cnt_r[p][CNT_EVT_LOST] <= cnt_r[p][CNT_EVT_LOST] + 32'(i_ing_cnt[p].evt_lost) + 32'd2;
        end
      end
    end
  end

  // The clear reaches the counter pipeline a cycle after the write, between
  // the increments presented before the write cycle and those from it on.
  logic                 ctx_clear_r;
  logic [CTX_IDX_W-1:0] ctx_clear_ctx_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_clear_r <= 1'b0;
    end else begin
      ctx_clear_r <= wr_fire && wr_addr == A_CTX_SELECT && wr_mask[CTX_CLEAR_BIT] &&
          wr_data[CTX_CLEAR_BIT];
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_clear_ctx_r <= merge(32'(ctx_sel_r), wr_mask, wr_data)[CTX_IDX_W-1:0];
  end

  // read channel; a write in the same cycle goes first
  logic                 rd_fire;
  logic [15:0]          rd_addr;
  logic                 rd_busy_r;
  logic                 rd_dec_r;
  logic [15:0]          rd_addr_r;
  logic [CTX_IDX_W-1:0] rd_ctx_r;
  logic                 rd_cnt_wait_r;
  logic                 rd_peek_wait_r;
  logic                 rd_peek_seq_r;
  logic                 rvalid_r;
  logic [31:0]          rdata_r;
  logic [1:0]           rresp_r;
  logic [31:0]          rd_value;
  logic                 rd_hit;
  logic                 rd_window;
  logic                 rd_peek;
  logic [PORT_W-1:0]    rd_port;
  logic [3:0]           rd_cnt;
  logic                 ctx_rd_valid;
  logic                 ctx_rd_r;
  logic [CNT_IDX_W-1:0] ctx_rd_cnt;
  logic                 ctx_rd_done;
  logic [31:0]          ctx_rd_data;

  // a read waits for an open class map write, so that it is performed after it
  assign rd_fire = run_r && i_axil_arvalid && !rd_busy_r && !wr_fire && !class_wait_r;
  assign o_axil_arready = rd_fire;
  assign rd_addr = {i_axil_araddr[15:2], 2'b00};

  // the address and the context selection are taken at the handshake
  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      rd_addr_r <= rd_addr;
      rd_ctx_r  <= ctx_sel_r;
    end
  end

  assign rd_port = PORT_W'((rd_addr_r - A_PORT_BASE) >> 6);
  assign rd_cnt = 4'(rd_addr_r[5:2]);
  assign rd_window = ctx_cnt_space(rd_addr_r);
  assign rd_peek = (rd_addr_r == A_CTX_STATE) || (rd_addr_r == A_CTX_NEXT_SEQ);

  always_comb begin
    rd_hit   = 1'b1;
    rd_value = '0;
    case (rd_addr_r)
      A_ID: rd_value = ID_VALUE;
      A_VERSION: rd_value = VERSION_VALUE;
      A_CONTROL: rd_value = 32'(enable_r);
      A_LOCAL_NID: rd_value = 32'(local_nid_r);
      A_CLASS_VC: rd_value = 32'(class_map_r);
      A_ADAPT_WEIGHT: rd_value = 32'(weight_r);
      A_PORT_ENABLE: rd_value = 32'(port_enable_r);
      A_PORT_STATUS: rd_value = {24'b0, 4'(i_cr_ready), 4'(i_link_up)};
      A_TIMEOUT: rd_value = 32'(timeout_r);
      A_QUIET: rd_value = 32'(quiet_r);
      A_ACK_TIMER: rd_value = 32'(ack_timer_r);
      A_EVENT_ENABLE: rd_value = 32'(evt_enable_r);
      A_IRQ_CAUSE: rd_value = 32'(irq_cause_r);
      A_IRQ_ENABLE: rd_value = 32'(irq_enable_r);
      A_ID_STATUS: rd_value = 32'(i_ids_free);
      A_STORE_STATUS: rd_value = {2'b0, i_unexp_free, 2'b0, i_posted_free};
      A_STALE_ACK: rd_value = stale_ack_r;
      A_CLASS_BUSY: rd_value = 32'(class_busy);
      A_ERR_COUNT: rd_value = err_count_r;
      A_CTX_SELECT: rd_value = 32'(ctx_sel_r);
      default: begin
        if (port_space(rd_addr_r)) begin
          rd_value = cnt_r[rd_port][rd_cnt];
        end else if (err_last_space(rd_addr_r)) begin
          rd_value = err_last_r[32*rd_addr_r[3:2]+:32];
        end else if (ord_space(rd_addr_r)) begin
          rd_value = 32'(ord_count_r[rd_addr_r[4:2]]);
        end else begin
          rd_hit = 1'b0;
        end
      end
    endcase
  end

  // Window reads wait for the counter pipeline or the context table. The
  // counter read enable is decoded at the handshake into a register of its
  // own, because it drives the read copies of all three counter lanes.
  assign ctx_rd_valid = ctx_rd_r;
  assign ctx_rd_cnt = CNT_IDX_W'((rd_addr_r - A_CTX_CNT) >> 2);
  assign o_ctx_peek_valid = rd_dec_r && rd_peek;
  assign o_ctx_peek_ctx = rd_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r      <= 1'b0;
      rd_dec_r       <= 1'b0;
      ctx_rd_r       <= 1'b0;
      rd_cnt_wait_r  <= 1'b0;
      rd_peek_wait_r <= 1'b0;
      rd_peek_seq_r  <= 1'b0;
      rvalid_r       <= 1'b0;
      rdata_r        <= '0;
      rresp_r        <= RESP_OKAY;
    end else begin
      rd_dec_r <= rd_fire;
      ctx_rd_r <= rd_fire && ctx_cnt_space(rd_addr);
      if (rd_fire) begin
        rd_busy_r <= 1'b1;
      end else if (rvalid_r && i_axil_rready) begin
        rd_busy_r <= 1'b0;
      end

      if (ctx_rd_valid) begin
        rd_cnt_wait_r <= 1'b1;
      end else if (ctx_rd_done) begin
        rd_cnt_wait_r <= 1'b0;
      end
      if (o_ctx_peek_valid) begin
        rd_peek_wait_r <= 1'b1;
        rd_peek_seq_r  <= (rd_addr_r == A_CTX_NEXT_SEQ);
      end else if (i_ctx_peek_done) begin
        rd_peek_wait_r <= 1'b0;
      end

      if (rd_dec_r && !rd_window && !rd_peek) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rd_value;
        rresp_r  <= rd_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (rd_cnt_wait_r && ctx_rd_done) begin
        rvalid_r <= 1'b1;
        rdata_r  <= ctx_rd_data;
        rresp_r  <= RESP_OKAY;
      end else if (rd_peek_wait_r && i_ctx_peek_done) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rd_peek_seq_r ? i_ctx_peek.next_seq : 32'(i_ctx_peek.state);
        rresp_r  <= RESP_OKAY;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;

  // per-context counters
  brg_csr_ctx #(
      .NUM_CTX    (NUM_CTX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (ctx_init_done),
      .i_ctx_cnt_valid(i_ctx_cnt_valid),
      .i_ctx_cnt      (i_ctx_cnt),
      .i_mdlv_valid   (i_mdlv_valid),
      .i_mdlv         (i_mdlv),
      .i_clear_valid  (ctx_clear_r),
      .i_clear_ctx    (ctx_clear_ctx_r),
      .i_rd_valid     (ctx_rd_valid),
      .i_rd_ctx       (rd_ctx_r),
      .i_rd_cnt       (ctx_rd_cnt),
      .o_rd_done      (ctx_rd_done),
      .o_rd_data      (ctx_rd_data)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_class_wr_done |-> class_wait_r)
  else $error("brg_csr: class map answer without a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) class_wait_r |-> !bvalid_r)
  else $error("brg_csr: class map write answered before its decision");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   class_done_r && class_refused_r != '0 |-> !class_evt_valid_r)
  else $error("brg_csr: class map refusal over a pending one");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ord_count_r[c]) <= NUM_PKT_IDS)
    else $error("brg_csr: ordered count of class %0d above %0d", c, NUM_PKT_IDS);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && !i_axil_bready |=>
                   o_axil_bvalid && $stable(o_axil_bresp))
  else $error("brg_csr: write response dropped while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid && !i_axil_rready |=>
                   o_axil_rvalid && $stable(o_axil_rdata))
  else $error("brg_csr: read data changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_r |->
                   !o_axil_awready && !o_axil_arready && !o_axil_wready)
  else $error("brg_csr: register access taken before the init sweep ended");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     port_live_r[p] == (port_rep_r[p] ^ port_pend_r[p][0]))
    else $error("brg_csr: port %0d events do not follow its link", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     port_lost[p] |-> port_pend_r[p] == PORT_PEND_MAX)
    else $error("brg_csr: port %0d event lost while its queue had room", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     port_take[p] |-> port_pend_r[p] != '0)
    else $error("brg_csr: port %0d event taken without a link change", p);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_evt_ready))
  else $error("brg_csr: two event sources taken in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_peek_valid |->
                   ##[1:8] i_ctx_peek_done)
  else $error("brg_csr: context read not answered within 8 cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_peek_done |-> rd_peek_wait_r)
  else $error("brg_csr: context read answer without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_rd_done |-> rd_cnt_wait_r)
  else $error("brg_csr: counter read data without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fire |-> !rd_busy_r && !rvalid_r)
  else $error("brg_csr: read taken while another is open");

endmodule
