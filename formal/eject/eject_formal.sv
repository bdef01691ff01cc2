module eject_formal
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    localparam int NUM_PORTS = 2,
    localparam int PORT_IDX_W = 1,
    localparam int QUEUE_FLITS = 2,
    localparam int COUNT_W = $clog2(QUEUE_FLITS + 1),
    localparam int BOUND = 24,
    localparam int TIMER_W = 6,
    localparam int REQ_WAIT = 4,
    localparam int REQ_WAIT_W = 3
) (
    input logic                                    i_clk,
    // one flit per port and cycle from the link
    input logic [  NUM_PORTS-1:0]                  i_app,
    input logic [  NUM_PORTS-1:0][      DVC_W-1:0] i_app_vc,
    input logic [  NUM_PORTS-1:0][   STREAM_W-1:0] i_app_stream,
    input logic [  NUM_PORTS-1:0]                  i_app_tail,
    input logic [  NUM_PORTS-1:0]                  i_app_tag,
    // ack reads take a read port
    input logic [  NUM_PORTS-1:0][NUM_STREAMS-1:0] i_rd_grant,
    input logic [NUM_STREAMS-1:0]                  i_ej_tready
);

  typedef struct packed {
    logic head;
    logic tail;
    logic tag;
  } entry_t;

  logic first_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  // ingress queues, one per port, data VC and stream
  entry_t   [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0][QUEUE_FLITS-1:0] q_entry_r;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0][    COUNT_W-1:0] q_count_r;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0][    COUNT_W-1:0] q_tails;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                  q_valid;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                  q_done;
  rx_meta_t [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0]                  q_meta;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0]                                   open_r;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][   STREAM_W-1:0]                  open_stream_r;
  logic     [  NUM_PORTS-1:0]                                                     app;
  logic     [  NUM_PORTS-1:0][       DVC_W-1:0]                                   app_vc;
  logic     [  NUM_PORTS-1:0]                                                     app_tail;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][    COUNT_W-1:0]                  open_len_r;
  logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][            1:0]                  open_idle_r;
  logic     [  NUM_PORTS-1:0][    STREAM_W-1:0]                                   app_stream;
  logic     [  NUM_PORTS-1:0]                                                     app_tag;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_req;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][      DVC_W-1:0]                  rd_vc;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_grant;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_grant_r;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_fire;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_valid_r;
  rx_meta_t [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_meta_r;
  logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                                   rd_tag_r;
  logic     [NUM_STREAMS-1:0]                                                     ej_tvalid;
  logic     [NUM_STREAMS-1:0]                                                     ej_tready;
  logic     [NUM_STREAMS-1:0]                                                     ej_tlast;
  logic     [NUM_STREAMS-1:0]                                                     dlv_valid;
  logic     [NUM_STREAMS-1:0]                                                     dlv_tag;
  logic     [NUM_STREAMS-1:0]                                                     req_waiting;
  logic     [NUM_STREAMS-1:0]                                                     rsp_start;
  logic     [NUM_STREAMS-1:0]                                                     req_start;
  logic     [NUM_STREAMS-1:0][  REQ_WAIT_W-1:0]                                   rsp_run_r;

  // the tagged packet
  logic                                                                           tag_used_r;
  logic                                                                           tag_wait_r;
  logic                                                                           tag_done_r;
  logic     [ PORT_IDX_W-1:0]                                                     tag_port_r;
  logic     [      DVC_W-1:0]                                                     tag_vc_r;
  logic     [   STREAM_W-1:0]                                                     tag_stream_r;
  logic     [    TIMER_W-1:0]                                                     timer_r;
  logic                                                                           tag_ready;

  eject_dut u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_q_valid  (q_valid),
      .i_q_done   (q_done),
      .i_q_meta   (q_meta),
      .o_rd_req   (rd_req),
      .o_rd_vc    (rd_vc),
      .i_rd_grant (rd_grant),
      .i_rd_valid (rd_valid_r),
      .i_rd_meta  (rd_meta_r),
      .i_rd_tag   (rd_tag_r),
      .o_ej_tvalid(ej_tvalid),
      .i_ej_tready(ej_tready),
      .o_ej_tlast (ej_tlast),
      .o_dlv_valid(dlv_valid),
      .o_dlv_tag  (dlv_tag),
      // deliveries are always taken
      .i_dlv_ready('1)
  );

  // the ack queue takes one read port per cycle, never the same one twice in a row
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_grant[p] = i_rd_grant[p];
      if (!i_rd_grant[p][0] && !i_rd_grant[p][1]) begin
        rd_grant[p] = '1;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!rd_grant_r[p][s]) begin
          rd_grant[p][s] = 1'b1;
        end
      end
    end
  end

  // the tracked stream is held ready while its packet waits
  always_comb begin
    ej_tready = i_ej_tready;
    if (tag_wait_r || tag_ready) begin
      ej_tready[tag_stream_r] = 1'b1;
    end
  end

  // appends: a head opens a packet on the chosen stream, later flits follow it.
  // A packet has at most QUEUE_FLITS flits, and once started it gets a flit at
  // least every third cycle, as a link that interleaves three VCs delivers it.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic forced;
      app_vc[p] = i_app_vc[p];
      forced = 1'b0;
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        if (open_r[p][v] && open_idle_r[p][v] == 2'd2 && !forced) begin
          app_vc[p] = DVC_W'(v);
          forced = 1'b1;
        end
      end
      app_stream[p] = open_r[p][app_vc[p]] ? open_stream_r[p][app_vc[p]] : i_app_stream[p];
      app_tail[p] = i_app_tail[p] || open_len_r[p][app_vc[p]] == COUNT_W'(QUEUE_FLITS - 1);
      app_tag[p] = i_app_tag[p] && !open_r[p][app_vc[p]] && !tag_used_r && p == 0;
      app[p] = (i_app[p] || forced) && rst_n
          && q_count_r[p][app_vc[p]][app_stream[p]] < COUNT_W'(QUEUE_FLITS);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          q_tails[p][v][s] = '0;
          for (int e = 0; e < QUEUE_FLITS; e++) begin
            if (COUNT_W'(e) < q_count_r[p][v][s] && q_entry_r[p][v][s][e].tail) begin
              q_tails[p][v][s] = q_tails[p][v][s] + 1'b1;
            end
          end
          q_valid[p][v][s] = q_count_r[p][v][s] != '0;
          q_done[p][v][s] = q_tails[p][v][s] != '0;
          q_meta[p][v][s] = '{
              head: q_entry_r[p][v][s][0].head,
              tail: q_entry_r[p][v][s][0].tail,
              err: 1'b0,
              msg: 1'b0,
              ticket: '0
          };
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rd_fire[p][s] = rd_req[p][s] && rd_grant[p][s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      q_count_r   <= '0;
      open_r      <= '0;
      open_len_r  <= '0;
      open_idle_r <= '0;
      rd_valid_r  <= '0;
      rd_grant_r  <= '1;
    end else begin
      rd_grant_r <= rd_grant;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          for (int s = 0; s < NUM_STREAMS; s++) begin
            logic pop;
            logic push;
            logic [COUNT_W-1:0] count;
            entry_t [QUEUE_FLITS-1:0] entries;
            pop = rd_fire[p][s] && 32'(rd_vc[p][s]) == v;
            push = app[p] && 32'(app_vc[p]) == v && 32'(app_stream[p]) == s;
            entries = q_entry_r[p][v][s];
            count = q_count_r[p][v][s];
            if (pop) begin
              entries = entries >> $bits(entry_t);
              count   = count - 1'b1;
            end
            if (push) begin
              entries[count[COUNT_W-2:0]] = '{
                  head: !open_r[p][v],
                  tail: app_tail[p],
                  tag: app_tag[p]
              };
              count = count + 1'b1;
            end
            q_entry_r[p][v][s] <= entries;
            q_count_r[p][v][s] <= count;
          end
        end
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          if (app[p] && 32'(app_vc[p]) == v) begin
            open_r[p][v] <= !app_tail[p];
            open_stream_r[p][v] <= app_stream[p];
            open_len_r[p][v] <= app_tail[p] ? '0 : open_len_r[p][v] + 1'b1;
            open_idle_r[p][v] <= '0;
          end else if (open_r[p][v]) begin
            open_idle_r[p][v] <= open_idle_r[p][v] + 2'(open_idle_r[p][v] != 2'd2);
          end
        end
        for (int s = 0; s < NUM_STREAMS; s++) begin
          rd_valid_r[p][s] <= rd_fire[p][s];
          rd_meta_r[p][s]  <= q_meta[p][rd_vc[p][s]][s];
          rd_tag_r[p][s]   <= q_entry_r[p][rd_vc[p][s]][s][0].tag;
        end
      end
    end
  end

  // responses started in a row on a stream while a complete request waits
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      req_waiting[s] = 1'b0;
      rsp_start[s]   = 1'b0;
      req_start[s]   = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (q_valid[p][DVC_REQ][s] && q_done[p][DVC_REQ][s] && q_entry_r[p][DVC_REQ][s][0].head) begin
          req_waiting[s] = 1'b1;
        end
        if (rd_fire[p][s] && q_entry_r[p][rd_vc[p][s]][s][0].head) begin
          rsp_start[s] = rsp_start[s] || rd_vc[p][s] == DVC_RSP;
          req_start[s] = req_start[s] || rd_vc[p][s] == DVC_REQ;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rsp_run_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!req_waiting[s] || req_start[s]) begin
          rsp_run_r[s] <= '0;
        end else if (rsp_start[s] && 32'(rsp_run_r[s]) < REQ_WAIT + 1) begin
          rsp_run_r[s] <= rsp_run_r[s] + 1'b1;
        end
      end
    end
  end

  // the tagged packet is complete at its queue head
  assign tag_ready = tag_used_r && !tag_wait_r && !tag_done_r
      && q_entry_r[tag_port_r][tag_vc_r][tag_stream_r][0].tag
      && q_valid[tag_port_r][tag_vc_r][tag_stream_r]
      && q_done[tag_port_r][tag_vc_r][tag_stream_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tag_used_r <= 1'b0;
      tag_wait_r <= 1'b0;
      tag_done_r <= 1'b0;
      timer_r    <= '0;
    end else begin
      if (app[0] && app_tag[0]) begin
        tag_used_r   <= 1'b1;
        tag_port_r   <= '0;
        tag_vc_r     <= app_vc[0];
        tag_stream_r <= app_stream[0];
      end
      if (tag_ready) begin
        tag_wait_r <= 1'b1;
        timer_r    <= '0;
      end else if (tag_wait_r) begin
        timer_r <= timer_r + 1'b1;
      end
      if (dlv_valid[tag_stream_r] && dlv_tag[tag_stream_r]) begin
        tag_wait_r <= 1'b0;
        tag_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // reads only from queues with a flit
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (rd_fire[p][s]) begin
            assert (q_valid[p][rd_vc[p][s]][s]);
          end
        end
      end

      // the tagged packet is delivered once, and within the bound
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (dlv_valid[s] && dlv_tag[s]) begin
          assert (32'(s) == 32'(tag_stream_r) && tag_used_r && !tag_done_r);
        end
      end
      assert (timer_r < TIMER_W'(BOUND));

      // at most REQ_WAIT responses start while a complete request waits
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (32'(rsp_run_r[s]) <= REQ_WAIT);
      end
    end
  end

endmodule
