module brg_ord_tbl_flags #(
    parameter int NUM_FLOWS = brg_pkg::NUM_FLOWS,
    parameter int FLOW_W = $clog2(NUM_FLOWS),
    localparam int LANES = 32,
    localparam int LANE_W = $clog2(LANES),
    localparam int WORD_W = FLOW_W - LANE_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // init sweep, one word of every bank per cycle while high
    input  logic              i_init,
    // events, one of each kind per cycle
    input  logic              i_resume_valid,
    input  logic [FLOW_W-1:0] i_resume_flow,
    input  logic              i_resume_repin,
    input  logic              i_freeze_valid,
    input  logic [FLOW_W-1:0] i_freeze_flow,
    input  logic              i_timeout_valid,
    input  logic [FLOW_W-1:0] i_timeout_flow,
    // lookup: read in L0, flags in L1 with every event presented up to L0
    input  logic              i_lk_valid,
    input  logic [FLOW_W-1:0] i_lk_flow,
    output logic              o_lk_frozen,
    output logic              o_lk_kept
);

  localparam int WORDS = NUM_FLOWS / LANES;

  // writers in the order they apply within one cycle: a freeze or timeout
  // presented with a resume of the same entry wins
  localparam int NUM_WRITERS = 3;
  localparam int WR_RESUME = 0;
  localparam int WR_FREEZE = 1;
  localparam int WR_TIMEOUT = 2;
  localparam int RD_LOOKUP = NUM_WRITERS;
  localparam int NUM_READERS = NUM_WRITERS + 1;

  typedef struct packed {
    logic frozen;
    logic kept;
  } flags_t;

  typedef flags_t [LANES-1:0] word_t;

  // init sweep
  logic   [     WORD_W-1:0]                  init_word_r;

  // events
  logic   [NUM_WRITERS-1:0]                  ev_valid;
  logic   [NUM_WRITERS-1:0][     FLOW_W-1:0] ev_flow;
  flags_t [NUM_WRITERS-1:0]                  ev_set;
  flags_t [NUM_WRITERS-1:0]                  ev_clr;

  // writer stage 1
  logic   [NUM_WRITERS-1:0]                  w1_valid_r;
  logic   [NUM_WRITERS-1:0][     FLOW_W-1:0] w1_flow_r;
  flags_t [NUM_WRITERS-1:0]                  w1_set_r;
  flags_t [NUM_WRITERS-1:0]                  w1_clr_r;
  flags_t [NUM_WRITERS-1:0][NUM_WRITERS-1:0] w1_bank;
  flags_t [NUM_WRITERS-1:0]                  w1_lane_new;
  word_t  [NUM_WRITERS-1:0]                  w1_word_new;

  // banks: one per writer, one copy per reader
  logic   [NUM_READERS-1:0]                  rd_en;
  logic   [NUM_READERS-1:0][     FLOW_W-1:0] rd_flow;
  word_t  [NUM_WRITERS-1:0][NUM_READERS-1:0] rd_data;
  logic   [NUM_WRITERS-1:0]                  bank_wr_en;
  logic   [NUM_WRITERS-1:0][     WORD_W-1:0] bank_wr_addr;
  word_t  [NUM_WRITERS-1:0]                  bank_wr_data;

  // writer stage 2, which writes the banks from registers
  logic   [NUM_WRITERS-1:0]                  w2_valid_r;
  logic   [NUM_WRITERS-1:0][     WORD_W-1:0] w2_addr_r;
  word_t  [NUM_WRITERS-1:0]                  w2_data_r;

  // last write of every bank, which the reads of that cycle missed
  logic   [NUM_WRITERS-1:0]                  pw_valid_r;
  logic   [NUM_WRITERS-1:0][     WORD_W-1:0] pw_addr_r;
  word_t  [NUM_WRITERS-1:0]                  pw_data_r;

  // lookup stage 1
  logic   [     FLOW_W-1:0]                  l1_flow_r;
  flags_t                                    l1_flags;

  function automatic flags_t apply(flags_t cur, flags_t set, flags_t clr);
    return (cur & ~clr) | set;
  endfunction

  // init sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_word_r <= '0;
    end else if (i_init) begin
      init_word_r <= init_word_r + 1'b1;
    end
  end

  // events
  assign ev_valid[WR_RESUME] = i_resume_valid;
  assign ev_flow[WR_RESUME] = i_resume_flow;
  assign ev_set[WR_RESUME] = '{frozen: 1'b0, kept: 1'b0};
  assign ev_clr[WR_RESUME] = '{frozen: 1'b1, kept: i_resume_repin};
  assign ev_valid[WR_FREEZE] = i_freeze_valid;
  assign ev_flow[WR_FREEZE] = i_freeze_flow;
  assign ev_set[WR_FREEZE] = '{frozen: 1'b1, kept: 1'b0};
  assign ev_clr[WR_FREEZE] = '{frozen: 1'b0, kept: 1'b0};
  assign ev_valid[WR_TIMEOUT] = i_timeout_valid;
  assign ev_flow[WR_TIMEOUT] = i_timeout_flow;
  assign ev_set[WR_TIMEOUT] = '{frozen: 1'b1, kept: 1'b1};
  assign ev_clr[WR_TIMEOUT] = '{frozen: 1'b0, kept: 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= '0;
    end else begin
      w1_valid_r <= ev_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_flow_r <= ev_flow;
    w1_set_r  <= ev_set;
    w1_clr_r  <= ev_clr;
  end

  // reads
  always_comb begin
    for (int r = 0; r < NUM_WRITERS; r++) begin
      rd_en[r]   = ev_valid[r];
      rd_flow[r] = ev_flow[r];
    end
    rd_en[RD_LOOKUP]   = i_lk_valid;
    rd_flow[RD_LOOKUP] = i_lk_flow;
  end

  // The flags of an entry are the XOR of its lanes in the three banks. A
  // writer writes its own lane so that the XOR becomes the new flags, which
  // lets three writers share one entry with one write port per bank.
  for (genvar b = 0; b < NUM_WRITERS; b++) begin : g_bank
    for (genvar r = 0; r < NUM_READERS; r++) begin : g_copy
      brg_ram_2p #(
          .DEPTH(WORDS),
          .WIDTH($bits(word_t))
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (bank_wr_en[b]),
          .i_wr_addr(bank_wr_addr[b]),
          .i_wr_data(bank_wr_data[b]),
          .i_rd_en  (rd_en[r]),
          .i_rd_addr(rd_flow[r][FLOW_W-1:LANE_W]),
          .o_rd_data(rd_data[b][r])
      );
    end
  end

  // writer stage 1: the banks with the writes of this and the previous cycle
  // and the lanes of the earlier writers of this cycle, then the own lane
  always_comb begin
    w1_bank     = '0;
    w1_lane_new = '0;
    w1_word_new = '0;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      flags_t cur;
      flags_t others;
      word_t  own_word;
      cur      = '0;
      others   = '0;
      own_word = '0;
      for (int b = 0; b < NUM_WRITERS; b++) begin
        word_t word;
        word = rd_data[b][w];
        if (pw_valid_r[b] && pw_addr_r[b] == w1_flow_r[w][FLOW_W-1:LANE_W]) begin
          word = pw_data_r[b];
        end
        if (w2_valid_r[b] && w2_addr_r[b] == w1_flow_r[w][FLOW_W-1:LANE_W]) begin
          word = w2_data_r[b];
        end
        if (b == w) begin
          own_word = word;
        end
        w1_bank[w][b] = word[w1_flow_r[w][LANE_W-1:0]];
        if (b < w && w1_valid_r[b] && w1_flow_r[b] == w1_flow_r[w]) begin
          w1_bank[w][b] = w1_lane_new[b];
        end
        cur = cur ^ w1_bank[w][b];
        if (b != w) begin
          others = others ^ w1_bank[w][b];
        end
      end
      w1_lane_new[w] = apply(cur, w1_set_r[w], w1_clr_r[w]) ^ others;
      w1_word_new[w] = own_word;
      w1_word_new[w][w1_flow_r[w][LANE_W-1:0]] = w1_lane_new[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_valid_r <= '0;
      pw_valid_r <= '0;
    end else begin
      w2_valid_r <= w1_valid_r;
      pw_valid_r <= w2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_WRITERS; b++) begin
      w2_addr_r[b] <= w1_flow_r[b][FLOW_W-1:LANE_W];
      w2_data_r[b] <= w1_word_new[b];
    end
    pw_addr_r <= w2_addr_r;
    pw_data_r <= w2_data_r;
  end

  // writer stage 2: the write ports take registers only
  always_comb begin
    for (int b = 0; b < NUM_WRITERS; b++) begin
      bank_wr_en[b]   = i_init || w2_valid_r[b];
      bank_wr_addr[b] = i_init ? init_word_r : w2_addr_r[b];
      bank_wr_data[b] = i_init ? '0 : w2_data_r[b];
    end
  end

  // lookup stage 1: the banks with the writes of this and the previous cycle,
  // then the events now in writer stage 1 in their order
  always_ff @(posedge i_clk) begin
    l1_flow_r <= i_lk_flow;
  end

  always_comb begin
    l1_flags = '0;
    for (int b = 0; b < NUM_WRITERS; b++) begin
      word_t word;
      word = rd_data[b][RD_LOOKUP];
      if (pw_valid_r[b] && pw_addr_r[b] == l1_flow_r[FLOW_W-1:LANE_W]) begin
        word = pw_data_r[b];
      end
      if (w2_valid_r[b] && w2_addr_r[b] == l1_flow_r[FLOW_W-1:LANE_W]) begin
        word = w2_data_r[b];
      end
      l1_flags = l1_flags ^ word[l1_flow_r[LANE_W-1:0]];
    end
    for (int w = 0; w < NUM_WRITERS; w++) begin
      if (w1_valid_r[w] && w1_flow_r[w] == l1_flow_r) begin
        l1_flags = apply(l1_flags, w1_set_r[w], w1_clr_r[w]);
      end
    end
  end

  assign o_lk_frozen = l1_flags.frozen;
  assign o_lk_kept   = l1_flags.kept;

  // assertions
  if (WORDS * LANES != NUM_FLOWS) begin : g_size_check
    $error("brg_ord_tbl_flags: NUM_FLOWS must be a multiple of %0d", LANES);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> ev_valid == '0 && !i_lk_valid)
  else $error("brg_ord_tbl_flags: access during the init sweep");

endmodule
