module tb_csr_unit;
  import brg_pkg::*;

  localparam int PORTS = 4;
  localparam int STREAMS = 2;
  localparam int EVT_SRC = 3 + PORTS;
  localparam int CTXS = NUM_CTX;
  localparam int CNTS = NUM_CTX_CNT;
  localparam int WATCHDOG = 400000;

  localparam logic [15:0] R_IRQ_CAUSE = 16'h0030;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] R_EVENT_ENABLE = 16'h002C;
  localparam logic [15:0] R_CTX_SELECT = 16'h0300;
  localparam logic [15:0] R_CTX_STATE = 16'h0304;
  localparam logic [15:0] R_CTX_NEXT_SEQ = 16'h0308;
  localparam logic [15:0] R_CTX_CNT = 16'h0320;
  localparam logic [31:0] CLEAR = 32'h8000_0000;
  localparam int EVT_LOST = 10;
  localparam int IRQ_EVT_LOST = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                      awvalid = 1'b0;
  logic                      awready;
  logic      [         15:0] awaddr = '0;
  logic                      wvalid = 1'b0;
  logic                      wready;
  logic      [         31:0] wdata = '0;
  logic      [          3:0] wstrb = '0;
  logic                      bvalid;
  logic                      bready = 1'b0;
  logic      [          1:0] bresp;
  logic                      arvalid = 1'b0;
  logic                      arready;
  logic      [         15:0] araddr = '0;
  logic                      rvalid;
  logic                      rready = 1'b0;
  logic      [         31:0] rdata;
  logic      [          1:0] rresp;
  logic                      evt_tvalid;
  logic      [    EVT_W-1:0] evt_tdata;
  logic                      irq;
  logic                      run;
  // these tests write no CLASS_VC, so a write is answered at once
  logic                      class_wr_valid;

  logic                      cnt_valid = 1'b0;
  ctx_cnt_t                  cnt = '0;
  logic      [  STREAMS-1:0] mdlv_valid = '0;
  mdlv_t     [  STREAMS-1:0] mdlv = '0;
  ing_cnt_t  [    PORTS-1:0] ing_cnt = '0;
  logic                      peek_valid;
  logic      [CTX_IDX_W-1:0] peek_ctx;
  logic                      peek_done = 1'b0;
  ctx_peek_t                 peek = '0;
  logic      [  EVT_SRC-1:0] src_valid = '0;
  evt_t      [  EVT_SRC-1:0] src_evt = '0;
  logic      [  EVT_SRC-1:0] src_ready;
  logic      [    PORTS-1:0] link_up = '0;

  int                        errors = 0;
  int                        checks = 0;
  int                        cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  brg_csr #(
      .NUM_PORTS  (PORTS),
      .NUM_STREAMS(STREAMS),
      .NUM_EVT_SRC(EVT_SRC),
      .NUM_INIT   (1)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (arready),
      .i_axil_araddr   (araddr),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_cfg           (),
      .o_class_wr_valid(class_wr_valid),
      .o_class_wr_map  (),
      .i_class_wr_done (class_wr_valid),
      .i_class_wr_refused('0),
      .i_class_map     (CLASS_VC_RESET),
      .i_ord_count     ('0),
      .i_init_done     (1'b1),
      .o_run           (run),
      .o_port_now      (),
      .o_port_live     (),
      .i_evt_valid     (src_valid),
      .i_evt           (src_evt),
      .o_evt_ready     (src_ready),
      .o_evt_tvalid    (evt_tvalid),
      .i_evt_tready    (1'b1),
      .o_evt_tdata     (evt_tdata),
      .o_irq           (irq),
      .i_link_up       (link_up),
      .i_cr_ready      ('0),
      .i_ids_free      ('0),
      .i_stale_ack     (1'b0),
      .i_posted_free   ('0),
      .i_unexp_free    ('0),
      .i_ing_cnt       (ing_cnt),
      .i_egr_cnt       ('0),
      .i_ctx_cnt_valid (cnt_valid),
      .i_ctx_cnt       (cnt),
      .i_mdlv_valid    (mdlv_valid),
      .i_mdlv          (mdlv),
      .o_ctx_peek_valid(peek_valid),
      .o_ctx_peek_ctx  (peek_ctx),
      .i_ctx_peek_done (peek_done),
      .i_ctx_peek      (peek)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  // a claim of the test that must have been exercised
  task automatic need(input bit ok, input string what);
    check(ok, {"not exercised: ", what});
  endtask

  // reference counts, kept from the lane inputs and the register accesses
  int unsigned model[CTXS][CNTS];
  int unsigned sel;
  ctx_peek_t peek_table[CTXS];

  typedef struct {
    logic [15:0] addr;
    int unsigned want;
    bit          known;
    int          ctx;
  } exp_t;
  exp_t exp_q[$];

  // coverage of the ordering cases
  int same_cycle_reads;
  int next_cycle_reads;
  int three_on_one;
  int back_to_back;
  int clear_with_traffic;
  int window_checked;
  int nm_dropped;

  int prev_ctx = -1;
  int prev_inc[CTXS];
  logic [CNTS-1:0] prev_mask[CTXS];

  function automatic bit is_window(input logic [15:0] addr);
    return addr >= R_CTX_CNT && addr < R_CTX_CNT + 16'(4 * CNTS);
  endfunction

  function automatic bit counts_nm(input int s);
    return mdlv_valid[s] && mdlv[s].status == MST_NOT_MATCHED && mdlv[s].ctx < 16'(CTXS);
  endfunction

  // Order inside one cycle, as specified: a read taken in the cycle sees the
  // counts before the cycle's increments, a clear taken in the cycle removes
  // the counts before them, and the cycle's increments are then added.
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model[c, k]) model[c][k] = 0;
      sel = 0;
      exp_q.delete();
      prev_ctx = -1;
    end else begin
      logic [CNTS-1:0] now_mask[int];
      now_mask.delete();
      if (cnt_valid) now_mask[int'(cnt.ctx)] = cnt.inc;
      for (int s = 0; s < STREAMS; s++) begin
        if (counts_nm(s)) begin
          int c;
          c = int'(mdlv[s].ctx);
          if (!now_mask.exists(c)) now_mask[c] = '0;
          now_mask[c][CNT_NOT_MATCHED] = 1'b1;
        end
      end

      if (arvalid && arready) begin
        exp_t e;
        e.addr  = {araddr[15:2], 2'b00};
        e.known = is_window(e.addr);
        e.ctx   = int'(sel);
        e.want  = 0;
        if (e.known) begin
          int k;
          k = (int'(e.addr) - int'(R_CTX_CNT)) / 4;
          e.want = model[sel][k];
          if (now_mask.exists(int'(sel)) && now_mask[int'(sel)][k]) same_cycle_reads++;
          if (prev_mask[sel][k] && prev_inc[sel] == cycle - 1) next_cycle_reads++;
        end
        exp_q.push_back(e);
      end

      if (awvalid && wvalid && awready && {awaddr[15:2], 2'b00} == R_CTX_SELECT) begin
        logic [31:0] merged;
        merged = sel;
        for (int b = 0; b < 4; b++) if (wstrb[b]) merged[8*b+:8] = wdata[8*b+:8];
        sel = int'(merged[CTX_IDX_W-1:0]);
        if (merged[31]) begin
          for (int k = 0; k < CNTS; k++) model[sel][k] = 0;
          if (now_mask.exists(int'(sel)) && prev_inc[sel] == cycle - 1) clear_with_traffic++;
        end
      end

      if (cnt_valid) begin
        for (int k = 0; k < CNTS; k++) if (cnt.inc[k]) model[cnt.ctx][k]++;
        if (int'(cnt.ctx) == prev_ctx) back_to_back++;
        prev_ctx = int'(cnt.ctx);
      end else begin
        prev_ctx = -1;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (counts_nm(s)) model[int'(mdlv[s].ctx)][CNT_NOT_MATCHED]++;
        else if (mdlv_valid[s]) nm_dropped++;
      end
      if (cnt_valid && counts_nm(
              0
          ) && counts_nm(
              1
          ) && int'(mdlv[0].ctx) == int'(cnt.ctx) && int'(mdlv[1].ctx) == int'(cnt.ctx)) begin
        three_on_one++;
      end
      foreach (now_mask[c]) begin
        prev_mask[c] = now_mask[c];
        prev_inc[c]  = cycle;
      end

      if (rvalid && rready) begin
        exp_t e;
        if (exp_q.size() == 0) begin
          check(0, "read data without a read");
        end else begin
          e = exp_q.pop_front();
          if (e.known) begin
            window_checked++;
            check(rdata == e.want && rresp == 2'b00, $sformatf(
                  "context %0d counter %0d read %0d/%0d, expected %0d",
                  e.ctx,
                  (e.addr - R_CTX_CNT) >> 2,
                  rdata,
                  rresp,
                  e.want
                  ));
          end
        end
      end
    end
  end

  // context table read: answered after 1 to 8 cycles
  int peek_wait = 0;
  int peek_req_ctx;
  always @(posedge clk) begin
    peek_done <= 1'b0;
    if (!rst_n) begin
      peek_wait = 0;
    end else begin
      if (peek_wait > 0) begin
        peek_wait--;
        if (peek_wait == 0) begin
          peek_done <= 1'b1;
          peek      <= peek_table[peek_req_ctx];
        end
      end
      if (peek_valid) begin
        check(peek_wait == 0, "second context read while one is open");
        check(int'(peek_ctx) == int'(sel), $sformatf(
              "context read of %0d, selection %0d", peek_ctx, sel));
        peek_req_ctx = int'(peek_ctx);
        peek_wait = $urandom_range(1, 8) - 1;
        if (peek_wait == 0) begin
          peek_done <= 1'b1;
          peek      <= peek_table[peek_req_ctx];
        end
      end
    end
  end

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    do @(posedge clk); while (!(awready && wready));
    // address and data are junk outside the handshake
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    awaddr  <= 16'($urandom());
    wdata   <= $urandom();
    wstrb   <= 4'($urandom());
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == 2'b00, $sformatf("write of %h response %0d", addr, bresp));
    bready <= 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    araddr  <= 16'($urandom());
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == 2'b00, $sformatf("read of %h response %0d", addr, rresp));
    rready <= 1'b0;
  endtask

  function automatic logic [15:0] cnt_addr(input int k);
    return R_CTX_CNT + 16'(4 * k);
  endfunction

  task automatic reset_block();
    rst_n      <= 1'b0;
    awvalid    <= 1'b0;
    wvalid     <= 1'b0;
    bready     <= 1'b0;
    arvalid    <= 1'b0;
    rready     <= 1'b0;
    cnt_valid  <= 1'b0;
    mdlv_valid <= '0;
    ing_cnt    <= '0;
    src_valid  <= '0;
    link_up    <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // lane traffic
  bit traffic_on = 0;
  bit traffic_was_on = 0;
  int lane_rate = 100;
  int hot_ctx[3];

  function automatic int pick_ctx();
    int r = $urandom_range(0, 99);
    if (r < 40) return hot_ctx[$urandom_range(0, 2)];
    if (r < 50) return (r < 45) ? 0 : CTXS - 1;
    return $urandom_range(0, CTXS - 1);
  endfunction

  function automatic mdlv_t pick_dlv(input int ctx);
    mdlv_t d;
    int r = $urandom_range(0, 99);
    d.ctx = 16'(ctx);
    d.status = MST_NOT_MATCHED;
    if (r < 10) d.status = match_status_e'($urandom_range(0, 3));
    else if (r < 15) d.ctx = 16'($urandom_range(CTXS, 65535));
    return d;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (traffic_on && run) begin
        int c;
        logic [CNTS-1:0] m;
        c = pick_ctx();
        m = CNTS'($urandom());
        if ($urandom_range(0, 3) == 0) m = '1;
        m[CNT_NOT_MATCHED] = 1'b0;
        cnt_valid <= ($urandom_range(1, 100) <= lane_rate);
        cnt.ctx   <= CTX_IDX_W'(c);
        cnt.inc   <= m;
        // a third of the cycles put all three lanes on one context
        for (int s = 0; s < STREAMS; s++) begin
          mdlv_valid[s] <= ($urandom_range(1, 100) <= lane_rate);
          mdlv[s] <= pick_dlv(($urandom_range(0, 2) == 0) ? c : pick_ctx());
        end
        traffic_was_on = 1;
      end else if (traffic_was_on) begin
        cnt_valid  <= 1'b0;
        mdlv_valid <= '0;
        traffic_was_on = 0;
      end
    end
  end

  // every counter of every context against the reference
  task automatic read_all();
    logic [31:0] data;
    for (int c = 0; c < CTXS; c++) begin
      write(R_CTX_SELECT, 32'(c));
      for (int k = 0; k < CNTS; k++) read(cnt_addr(k), data);
    end
  endtask

  // full rate on all lanes with window reads and clears
  task automatic test_random();
    logic [31:0] data;
    reset_block();
    foreach (hot_ctx[i]) hot_ctx[i] = $urandom_range(0, CTXS - 1);
    traffic_on = 1;
    lane_rate  = 100;
    for (int n = 0; n < 3000; n++) begin
      int r = $urandom_range(0, 99);
      if (r < 30) begin
        if ($urandom_range(0, 3) == 0)
          write(R_CTX_SELECT, 32'(hot_ctx[$urandom_range(0, 2)]) | CLEAR);
        else write(R_CTX_SELECT, 32'(pick_ctx()));
      end else begin
        read(cnt_addr($urandom_range(0, CNTS - 1)), data);
      end
      if (n % 500 == 499) foreach (hot_ctx[i]) hot_ctx[i] = $urandom_range(0, CTXS - 1);
    end

    // Some seeds put fewer than six of the clears above next to an increment of their
    // context, so clears of the hot contexts go on until six have.
    for (int n = 0; n < 1000 && clear_with_traffic <= 5; n++)
      write(R_CTX_SELECT, 32'(hot_ctx[$urandom_range(0, 2)]) | CLEAR);
    traffic_on = 0;
    repeat (4) @(posedge clk);
    read_all();
    $display(
        "reads in the increment cycle %0d, one cycle after %0d, three lanes on one context %0d",
        same_cycle_reads, next_cycle_reads, three_on_one);
    $display("back-to-back %0d, clears among increments %0d, window reads checked %0d",
             back_to_back, clear_with_traffic, window_checked);
    need(same_cycle_reads > 20, $sformatf(
         "reads in the cycle of an increment (%0d)", same_cycle_reads));
    need(next_cycle_reads > 20, $sformatf(
         "reads one cycle after an increment (%0d)", next_cycle_reads));
    need(three_on_one > 100, $sformatf("three lanes on one context (%0d)", three_on_one));
    need(back_to_back > 100, $sformatf("back-to-back increments (%0d)", back_to_back));
    need(clear_with_traffic > 5, $sformatf("clears among increments (%0d)", clear_with_traffic));
    need(nm_dropped > 100, "deliveries that do not count");
    need(window_checked > CTXS * CNTS, "window reads");
  endtask

  // one increment of counter k of a context on a lane, in the next cycle
  task automatic present_inc(input int ctx, input int k, input int lane);
    if (lane == 0) begin
      cnt_valid <= 1'b1;
      cnt.ctx   <= CTX_IDX_W'(ctx);
      cnt.inc   <= CNTS'(1) << k;
    end else begin
      mdlv_valid[lane-1] <= 1'b1;
      mdlv[lane-1] <= '{ctx: 16'(ctx), status: MST_NOT_MATCHED};
    end
  endtask

  task automatic lanes_idle();
    cnt_valid  <= 1'b0;
    mdlv_valid <= '0;
  endtask

  // An increment presented at cycle t + delta around a read taken at cycle t.
  // A read taken in the cycle of the increment, or before it, does not see it.
  task automatic incr_around_read(input int ctx, input int k, input int delta, input int lane);
    int unsigned base;
    logic [31:0] data;
    write(R_CTX_SELECT, 32'(ctx));
    read(cnt_addr(k), data);
    base = data;
    @(posedge clk);
    if (delta < 0) begin
      present_inc(ctx, k, lane);
      @(posedge clk);
      lanes_idle();
    end
    arvalid <= 1'b1;
    araddr  <= cnt_addr(k);
    rready  <= 1'b1;
    if (delta == 0) present_inc(ctx, k, lane);
    @(negedge clk);
    check(arready, "directed read not taken at once");
    @(posedge clk);
    arvalid <= 1'b0;
    lanes_idle();
    if (delta > 0) present_inc(ctx, k, lane);
    @(posedge clk);
    lanes_idle();
    while (!rvalid) @(posedge clk);
    data = rdata;
    rready <= 1'b0;
    @(posedge clk);
    if (delta < 0) begin
      check(data == base + 1, $sformatf(
            "read one cycle after its increment gave %0d, expected %0d", data, base + 1));
    end else begin
      check(data == base, $sformatf(
            "read at increment offset %0d gave %0d, expected %0d", delta, data, base));
      read(cnt_addr(k), data);
      check(data == base + 1, $sformatf(
            "read after the increment gave %0d, expected %0d", data, base + 1));
    end
  endtask

  // clear taken in cycle w, increments of the context in w-1 and in w
  // A clear taken in cycle w, increments of the context in w-1 and in w, and
  // optionally a read of POST taken in w-1 or in w+1.
  task automatic clear_between(input int ctx, input int read_at);
    logic [31:0] data;
    logic [31:0] base;
    logic [31:0] seen;
    write(R_CTX_SELECT, 32'(ctx));
    read(cnt_addr(CNT_POST), base);
    @(posedge clk);
    cnt_valid     <= 1'b1;
    cnt.ctx       <= CTX_IDX_W'(ctx);
    cnt.inc       <= 9'h1DF;
    mdlv_valid[0] <= 1'b1;
    mdlv[0]       <= '{ctx: 16'(ctx), status: MST_NOT_MATCHED};
    if (read_at < 0) begin
      arvalid <= 1'b1;
      araddr  <= cnt_addr(CNT_POST);
      @(negedge clk);
      check(arready, "read before the clear not taken at once");
    end
    @(posedge clk);
    arvalid       <= 1'b0;
    rready        <= 1'b1;
    cnt.inc       <= 9'h001;
    mdlv_valid[0] <= 1'b0;
    mdlv_valid[1] <= 1'b1;
    mdlv[1]       <= '{ctx: 16'(ctx), status: MST_NOT_MATCHED};
    awvalid       <= 1'b1;
    awaddr        <= R_CTX_SELECT;
    wvalid        <= 1'b1;
    wdata         <= CLEAR | 32'(ctx);
    wstrb         <= 4'hF;
    bready        <= 1'b1;
    @(negedge clk);
    check(awready, "directed clear not taken at once");
    @(posedge clk);
    cnt_valid  <= 1'b0;
    mdlv_valid <= '0;
    awvalid    <= 1'b0;
    wvalid     <= 1'b0;
    if (read_at > 0) begin
      arvalid <= 1'b1;
      araddr  <= cnt_addr(CNT_POST);
      @(negedge clk);
      check(arready, "read after the clear not taken at once");
      @(posedge clk);
      arvalid <= 1'b0;
    end
    if (read_at != 0) begin
      while (!rvalid) @(posedge clk);
      seen = rdata;
      @(posedge clk);
      check(seen == ((read_at < 0) ? base : 32'd1), $sformatf(
            "POST read at offset %0d from the clear gave %0d, base %0d", read_at, seen, base));
    end
    // the write response has been taken by now, bready being high
    repeat (3) @(posedge clk);
    rready <= 1'b0;
    bready <= 1'b0;
    for (int k = 0; k < CNTS; k++) begin
      read(cnt_addr(k), data);
      check(data == ((k == CNT_POST || k == CNT_NOT_MATCHED) ? 1 : 0), $sformatf(
            "counter %0d after the clear %0d", k, data));
    end
  endtask

  // CLEAR acts only with byte 3 written, on the context that the write selects
  task automatic clear_strobes();
    logic [31:0] data;
    write(R_CTX_SELECT, 32'd17);
    incr_around_read(17, CNT_MSG, -1, 0);
    incr_around_read(18, CNT_MSG, -1, 0);
    write(R_CTX_SELECT, CLEAR | 32'd17, 4'h7);
    read(cnt_addr(CNT_MSG), data);
    check(data != 0, "CLEAR without byte 3 written cleared the counters");
    write(R_CTX_SELECT, CLEAR | 32'd99, 4'h8);
    read(cnt_addr(CNT_MSG), data);
    check(data == 0, "CLEAR with byte 3 alone did not clear the selected context");
    write(R_CTX_SELECT, 32'd18);
    read(cnt_addr(CNT_MSG), data);
    check(data != 0, "CLEAR with byte 3 alone cleared another context");
  endtask

  task automatic test_directed();
    int unsigned t0;
    logic [31:0] data;
    reset_block();
    t0 = cycle;
    read(cnt_addr(0), data);
    check(cycle - t0 > NUM_CTX, $sformatf(
          "register read completed %0d cycles after reset, before the sweep", cycle - t0));
    for (int c = 0; c < CTXS; c += 51) begin
      for (int k = 0; k < CNTS; k++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          incr_around_read(c, k, delta, (k == CNT_NOT_MATCHED) ? 1 + ((c + delta + 1) % 2) : 0);
        end
      end
    end
    for (int c = 3; c < CTXS; c += 64) begin
      for (int read_at = -1; read_at <= 1; read_at++) clear_between(c, read_at);
    end
    clear_strobes();
    // every lane on one context for many cycles, then a reset and the sweep
    foreach (hot_ctx[i]) hot_ctx[i] = 9;
    traffic_on = 1;
    repeat (2000) @(posedge clk);
    traffic_on = 0;
    repeat (4) @(posedge clk);
    write(R_CTX_SELECT, 32'd9);
    read(cnt_addr(CNT_NOT_MATCHED), data);
    need(data > 1000, "a long run on one context");
    reset_block();
    read_all();
    need(same_cycle_reads > 40, "reads in the cycle of an increment");
    need(clear_with_traffic >= 4, "clears among increments");
  endtask

  // lost events: port counter and interrupt cause
  task automatic test_evt_lost();
    int lost[PORTS];
    logic [31:0] data;
    reset_block();
    write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    read(R_IRQ_ENABLE, data);
    check(data == 32'h9FFF, $sformatf("IRQ_ENABLE writable bits %h", data));
    write(R_IRQ_ENABLE, 32'h0);
    repeat (3) @(posedge clk);
    check(!irq, "interrupt with nothing enabled");
    foreach (lost[p]) lost[p] = 0;
    for (int n = 0; n < 400; n++) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        bit pulse = ($urandom_range(0, 3) == 0) && (p != 3 || n > 200);
        ing_cnt[p].evt_lost <= pulse;
        if (pulse) lost[p]++;
      end
    end
    @(posedge clk);
    ing_cnt <= '0;
    repeat (2) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      read(16'h0100 + 16'(64 * p + 4 * EVT_LOST), data);
      check(data == 32'(lost[p]), $sformatf("port %0d EVT_LOST %0d, expected %0d", p, data, lost[p]
            ));
    end
    read(R_IRQ_CAUSE, data);
    check(data == 32'h8000, $sformatf("IRQ_CAUSE after lost events %h", data));
    check(!irq, "interrupt while EVT_LOST is not enabled");
    check(!evt_tvalid, "lost events raise no event");
    write(R_IRQ_ENABLE, 32'h8000);
    repeat (3) @(posedge clk);
    check(irq, "interrupt with EVT_LOST enabled");
    write(R_IRQ_CAUSE, 32'h0000_7FFF);
    read(R_IRQ_CAUSE, data);
    check(data == 32'h8000, "write of zero to bit 15 leaves it set");
    write(R_IRQ_CAUSE, 32'h8000);
    read(R_IRQ_CAUSE, data);
    check(data == 0, $sformatf("IRQ_CAUSE after write one to clear %h", data));
    repeat (3) @(posedge clk);
    check(!irq, "interrupt low after the clear");
    // a loss in the cycle of the clearing write keeps the bit
    awvalid <= 1'b1;
    awaddr <= R_IRQ_CAUSE;
    wvalid <= 1'b1;
    wdata <= 32'h8000;
    wstrb <= 4'hF;
    bready <= 1'b1;
    ing_cnt[2].evt_lost <= 1'b1;
    @(negedge clk);
    check(awready, "clearing write not taken at once");
    @(posedge clk);
    ing_cnt <= '0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    read(R_IRQ_CAUSE, data);
    check(data == 32'h8000, "a loss in the cycle of the clear leaves the cause set");
    read(16'h0100 + 16'(64 * 2 + 4 * EVT_LOST), data);
    check(data == 32'(lost[2] + 1), "EVT_LOST of port 2 after one more loss");
    write(R_IRQ_ENABLE, 32'h0);
    repeat (3) @(posedge clk);
    check(!irq, "interrupt low once disabled");
  endtask

  // port events as they leave the event stream, with the cycle
  typedef struct {
    int port;
    bit up;
    int at;
  } port_rec_t;
  port_rec_t port_log[$];

  always @(posedge clk) begin
    if (rst_n && evt_tvalid) begin
      evt_t e;
      evt_port_t b;
      e = evt_t'(evt_tdata);
      b = evt_port_t'(e.body);
      if (e.kind == EVT_PORT_DOWN || e.kind == EVT_PORT_UP) begin
        port_log.push_back('{port: int'(b.port), up: e.kind == EVT_PORT_UP, at: cycle});
      end
    end
  end

  function automatic string port_events(input int port);
    string out;
    out = "";
    foreach (port_log[i]) begin
      if (port_log[i].port == port) out = {out, port_log[i].up ? "U" : "D"};
    end
    return out;
  endfunction

  // every source offers a new event in every cycle
  int src_sent[EVT_SRC];
  always @(posedge clk) begin
    for (int s = 0; s < EVT_SRC; s++) begin
      if (src_valid[s] && src_ready[s]) src_sent[s]++;
      src_evt[s].kind <= EVT_MATCH;
      src_evt[s].body <= 124'({s[15:0], 32'(src_sent[s])});
    end
  end

  // One port bouncing every 7 cycles and another changing every 25 cycles
  // while all sources keep the event merge busy and the stream is open. The
  // slow port's events are all raised, in order, each within the bound set by
  // round-robin service of the merge inputs and of the ports.
  task automatic test_port_fair();
    localparam int FAST = 0;
    localparam int SLOW = 3;
    localparam int SLOW_CHANGES = 16;
    localparam int BOUND = PORTS * (EVT_SRC + 2) + 16;
    int fast_changes;
    int slow_at[$];
    int lost[PORTS];
    string want;
    logic [31:0] data;
    reset_block();
    port_log.delete();
    foreach (src_sent[s]) src_sent[s] = 0;
    link_up <= (PORTS'(1) << FAST) | (PORTS'(1) << SLOW);
    write(16'h0008, 32'h1);
    for (int n = 0; n < 200 && port_log.size() < 2; n++) @(posedge clk);
    check(port_events(FAST) == "U" && port_events(SLOW) == "U", "PORT_UP after enable");
    port_log.delete();

    src_valid <= '1;
    repeat (50) @(posedge clk);
    fast_changes = 0;
    fork
      begin
        for (int k = 0; k < SLOW_CHANGES; k++) begin
          repeat (25) @(posedge clk);
          link_up[SLOW] <= ~link_up[SLOW];
          slow_at.push_back(cycle);
        end
      end
      begin
        for (int k = 0; k < SLOW_CHANGES * 25 / 7; k++) begin
          repeat (7) @(posedge clk);
          link_up[FAST] <= ~link_up[FAST];
          fast_changes++;
        end
      end
    join
    repeat (100) @(posedge clk);
    src_valid <= '0;
    repeat (200) @(posedge clk);

    for (int p = 0; p < PORTS; p++) begin
      read(16'h0100 + 16'(64 * p + 4 * EVT_LOST), data);
      lost[p] = int'(data);
    end
    want = "";
    for (int k = 0; k < SLOW_CHANGES; k++) want = {want, (k % 2 == 0) ? "D" : "U"};
    check(port_events(SLOW) == want, $sformatf("port %0d events %s, expected %s", SLOW,
                                               port_events(SLOW), want));
    check(lost[SLOW] == 0, $sformatf("port %0d EVT_LOST %0d, expected 0", SLOW, lost[SLOW]));
    begin
      int k;
      k = 0;
      foreach (port_log[i]) begin
        if (port_log[i].port == SLOW && k < slow_at.size()) begin
          check(port_log[i].at - slow_at[k] <= BOUND, $sformatf(
                "port %0d change %0d at cycle %0d raised at cycle %0d", SLOW, k, slow_at[k],
                port_log[i].at));
          k++;
        end
      end
    end

    // the fast port is over its share, so it may lose changes in pairs
    want = "";
    for (int k = 0; k < port_events(FAST).len(); k++) want = {want, (k % 2 == 0) ? "D" : "U"};
    check(port_events(FAST) == want, $sformatf("port %0d events %s do not alternate from D",
                                               FAST, port_events(FAST)));
    check(port_events(FAST).len() + lost[FAST] == fast_changes, $sformatf(
          "port %0d: %0d events and EVT_LOST %0d for %0d changes", FAST,
          port_events(FAST).len(), lost[FAST], fast_changes));
    for (int p = 0; p < PORTS; p++) begin
      if (p != FAST && p != SLOW) begin
        check(port_events(p) == "" && lost[p] == 0, $sformatf("port %0d events %s", p,
                                                               port_events(p)));
      end
    end
    for (int s = 0; s < EVT_SRC; s++) need(src_sent[s] > 50, $sformatf("source %0d busy", s));
  endtask

  // state and next post sequence from the context table
  task automatic test_state();
    logic [31:0] data;
    reset_block();
    foreach (peek_table[c]) begin
      peek_table[c].state    = 2'($urandom());
      peek_table[c].next_seq = $urandom();
    end
    for (int n = 0; n < 300; n++) begin
      int c = $urandom_range(0, CTXS - 1);
      write(R_CTX_SELECT, 32'(c));
      read(R_CTX_STATE, data);
      check(data == 32'(peek_table[c].state), $sformatf(
            "context %0d state %0d, expected %0d", c, data, peek_table[c].state));
      read(R_CTX_NEXT_SEQ, data);
      check(data == peek_table[c].next_seq, $sformatf(
            "context %0d next sequence %h, expected %h", c, data, peek_table[c].next_seq));
      read(R_CTX_SELECT, data);
      check(data == 32'(c), $sformatf("CTX_SELECT read %h, expected %h", data, c));
    end
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (peek_table[c]) peek_table[c] = '0;
    foreach (prev_inc[c]) prev_inc[c] = -10;
    foreach (prev_mask[c]) prev_mask[c] = '0;
    if (!$value$plusargs("test=%s", test)) test = "csr_ctx_random";
    fork
      begin
        case (test)
          "csr_ctx_random": test_random();
          "csr_ctx_directed": test_directed();
          "csr_evt_lost": test_evt_lost();
          "csr_ctx_state": test_state();
          "csr_port_fair": test_port_fair();
          default: check(0, {"unknown test ", test});
        endcase
      end
      begin
        while (cycle < WATCHDOG) @(posedge clk);
        check(0, "cycle watchdog");
      end
    join_any
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 10) $display("TEST PASSED");
    else $display("FAIL %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
