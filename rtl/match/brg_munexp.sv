module brg_munexp
  import brg_pkg::*;
#(
    parameter  int NUM_CTX        = brg_pkg::NUM_CTX,
    parameter  int UNEXP_ENTRIES  = brg_pkg::UNEXP_ENTRIES,
    parameter  int MATCH_BINS     = brg_pkg::MATCH_BINS,
    parameter  int CHAIN_LIMIT    = brg_pkg::CHAIN_LIMIT,
    parameter  int AGE_WALK_LIMIT = brg_pkg::AGE_WALK_LIMIT,
    localparam int NUM_LIST       = 4,
    localparam int NUM_HASHED     = 3,
    localparam int LIST_W         = 2,
    localparam int PTR_W          = (UNEXP_ENTRIES > 1) ? $clog2(UNEXP_ENTRIES) : 1,
    localparam int BIN_IDX_W      = (MATCH_BINS > 1) ? $clog2(MATCH_BINS) : 1,
    localparam int CTX_IDX_W      = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int COUNT_W        = $clog2(UNEXP_ENTRIES + 1)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    output logic                                 o_init_done,
    // bin reads of the three hashed chains and the age list, data in the next cycle
    input  logic                                 i_bin_rd_en,
    input  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] i_bin_rd_bin,
    input  logic [ CTX_IDX_W-1:0]                i_bin_rd_ctx,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_bin_head,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_bin_tail,
    output logic [  NUM_LIST-1:0][  COUNT_W-1:0] o_bin_len,
    // bin writes
    input  logic [  NUM_LIST-1:0]                i_bin_wr_en,
    input  logic [NUM_HASHED-1:0][BIN_IDX_W-1:0] i_bin_wr_bin,
    input  logic [ CTX_IDX_W-1:0]                i_bin_wr_ctx,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_bin_wr_head,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_bin_wr_tail,
    input  logic [  NUM_LIST-1:0][  COUNT_W-1:0] i_bin_wr_len,
    // walk of one list, started in the cycle after the bin read
    input  logic                                 i_walk_start,
    input  logic [    LIST_W-1:0]                i_walk_list,
    input  logic                                 i_walk_window,
    input  logic [     CTX_W-1:0]                i_walk_ctx,
    input  logic [    RANK_W-1:0]                i_walk_rank,
    input  logic [     TAG_W-1:0]                i_walk_tag,
    input  logic                                 i_walk_any_src,
    input  logic [     TAG_W-1:0]                i_walk_mask,
    output logic                                 o_walk_more,
    // the age list held more than AGE_WALK_LIMIT headers, so the walk stopped early
    output logic                                 o_walk_over,
    output logic                                 o_cand_found,
    output logic [     PTR_W-1:0]                o_cand_ptr,
    output logic [     CTX_W-1:0]                o_cand_ctx,
    output logic [    RANK_W-1:0]                o_cand_rank,
    output logic [     TAG_W-1:0]                o_cand_tag,
    output logic [  HANDLE_W-1:0]                o_cand_stamp,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_cand_prev,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_cand_next,
    // purge read of one entry
    input  logic                                 i_purge_rd_en,
    input  logic [     PTR_W-1:0]                i_purge_rd_ptr,
    output logic [     CTX_W-1:0]                o_purge_ctx,
    output logic [    RANK_W-1:0]                o_purge_rank,
    output logic [     TAG_W-1:0]                o_purge_tag,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_purge_prev,
    output logic [  NUM_LIST-1:0][    PTR_W-1:0] o_purge_next,
    // entry writes
    input  logic                                 i_key_wr_en,
    input  logic [     PTR_W-1:0]                i_key_wr_ptr,
    input  logic [     CTX_W-1:0]                i_key_wr_ctx,
    input  logic [    RANK_W-1:0]                i_key_wr_rank,
    input  logic [     TAG_W-1:0]                i_key_wr_tag,
    input  logic [  HANDLE_W-1:0]                i_key_wr_stamp,
    input  logic [  NUM_LIST-1:0]                i_prev_wr_en,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_prev_wr_ptr,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_prev_wr_data,
    input  logic [  NUM_LIST-1:0]                i_next_wr_en,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_next_wr_ptr,
    input  logic [  NUM_LIST-1:0][    PTR_W-1:0] i_next_wr_data,
    // entry allocation
    output logic                                 o_alloc_valid,
    output logic [     PTR_W-1:0]                o_alloc_ptr,
    input  logic                                 i_alloc_en,
    input  logic                                 i_free_en,
    input  logic [     PTR_W-1:0]                i_free_ptr,
    output logic [   COUNT_W-1:0]                o_free_count
);

  localparam int HASHED_LEN_W = $clog2(CHAIN_LIMIT + 1);
  localparam int HASHED_DATA_W = 2 * PTR_W + HASHED_LEN_W;
  localparam int AGE_DATA_W = 2 * PTR_W + COUNT_W;
  localparam int KEY_W = CTX_W + RANK_W + TAG_W + HANDLE_W;
  localparam int SWEEP_DEPTH = (MATCH_BINS > NUM_CTX) ? MATCH_BINS : NUM_CTX;
  localparam int SWEEP_W = $clog2(SWEEP_DEPTH);

  typedef struct packed {
    logic [PTR_W-1:0]        head;
    logic [PTR_W-1:0]        tail;
    logic [HASHED_LEN_W-1:0] len;
  } hashed_bin_t;

  typedef struct packed {
    logic [PTR_W-1:0]   head;
    logic [PTR_W-1:0]   tail;
    logic [COUNT_W-1:0] len;
  } age_bin_t;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [RANK_W-1:0]   rank;
    logic [TAG_W-1:0]    tag;
    logic [HANDLE_W-1:0] stamp;
  } key_t;

  // init sweep of the bin tables
  logic sweep_r;
  logic [SWEEP_W-1:0] sweep_idx_r;
  logic sweep_last;

  assign sweep_last = (sweep_idx_r == SWEEP_W'(SWEEP_DEPTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= 1'b1;
      sweep_idx_r <= '0;
    end else if (sweep_r) begin
      sweep_idx_r <= sweep_idx_r + 1'b1;
      if (sweep_last) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweep_r;

  // hashed bin tables
  // Every macro of a table takes its write from the registers of a write stage, one
  // cycle after the write ports. A read in the cycle of that registered write gets
  // the old word from the macro, so it takes the registered word instead.
  for (genvar l = 0; l < NUM_HASHED; l++) begin : g_hashed_bin
    hashed_bin_t wr_data;
    hashed_bin_t rd_data;
    logic sweep_write;
    logic wr_en;
    logic wr_en_r;
    logic [BIN_IDX_W-1:0] wr_bin_r;
    hashed_bin_t wr_data_r;
    logic bypass_r;
    hashed_bin_t bypass_data_r;
    hashed_bin_t bin_data;

    assign sweep_write = sweep_r && (32'(sweep_idx_r) < MATCH_BINS);
    assign wr_en = sweep_write || (!sweep_r && i_bin_wr_en[l]);
    assign wr_data = sweep_r ? '0 : hashed_bin_t'{
            head: i_bin_wr_head[l],
            tail: i_bin_wr_tail[l],
            len: HASHED_LEN_W'(i_bin_wr_len[l])
        };

    // write stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_en_r <= 1'b0;
      end else begin
        wr_en_r <= wr_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_en) begin
        wr_bin_r  <= sweep_r ? BIN_IDX_W'(sweep_idx_r) : i_bin_wr_bin[l];
        wr_data_r <= wr_data;
      end
    end

    brg_ram_2p #(
        .DEPTH(MATCH_BINS),
        .WIDTH(HASHED_DATA_W)
    ) u_bins (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_bin_r),
        .i_wr_data(wr_data_r),
        .i_rd_en  (i_bin_rd_en),
        .i_rd_addr(i_bin_rd_bin[l]),
        .o_rd_data(rd_data)
    );

    // bypass of the registered write
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r <= 1'b0;
      end else if (i_bin_rd_en) begin
        bypass_r <= wr_en_r && (wr_bin_r == i_bin_rd_bin[l]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_bin_rd_en) begin
        bypass_data_r <= wr_data_r;
      end
    end

    assign bin_data = bypass_r ? bypass_data_r : rd_data;
    assign o_bin_head[l] = bin_data.head;
    assign o_bin_tail[l] = bin_data.tail;
    assign o_bin_len[l] = COUNT_W'(bin_data.len);
  end

  // age list heads, one per context, with a write stage and bypass as above
  age_bin_t age_wr_data;
  age_bin_t age_rd_data;
  logic age_sweep_write;
  logic age_wr_en;
  logic age_wr_en_r;
  logic [CTX_IDX_W-1:0] age_wr_ctx_r;
  age_bin_t age_wr_data_r;
  logic age_bypass_r;
  age_bin_t age_bypass_data_r;
  age_bin_t age_data;

  assign age_sweep_write = sweep_r && (32'(sweep_idx_r) < NUM_CTX);
  assign age_wr_en = age_sweep_write || (!sweep_r && i_bin_wr_en[NUM_LIST-1]);
  assign age_wr_data = sweep_r ? '0 : age_bin_t'{
          head: i_bin_wr_head[NUM_LIST-1],
          tail: i_bin_wr_tail[NUM_LIST-1],
          len: i_bin_wr_len[NUM_LIST-1]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_wr_en_r <= 1'b0;
    end else begin
      age_wr_en_r <= age_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (age_wr_en) begin
      age_wr_ctx_r  <= sweep_r ? CTX_IDX_W'(sweep_idx_r) : i_bin_wr_ctx;
      age_wr_data_r <= age_wr_data;
    end
  end

  brg_ram_2p #(
      .DEPTH(NUM_CTX),
      .WIDTH(AGE_DATA_W)
  ) u_age_bins (
      .i_clk    (i_clk),
      .i_wr_en  (age_wr_en_r),
      .i_wr_addr(age_wr_ctx_r),
      .i_wr_data(age_wr_data_r),
      .i_rd_en  (i_bin_rd_en),
      .i_rd_addr(i_bin_rd_ctx),
      .o_rd_data(age_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_bypass_r <= 1'b0;
    end else if (i_bin_rd_en) begin
      age_bypass_r <= age_wr_en_r && (age_wr_ctx_r == i_bin_rd_ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bin_rd_en) begin
      age_bypass_data_r <= age_wr_data_r;
    end
  end

  assign age_data = age_bypass_r ? age_bypass_data_r : age_rd_data;
  assign o_bin_head[NUM_LIST-1] = age_data.head;
  assign o_bin_tail[NUM_LIST-1] = age_data.tail;
  assign o_bin_len[NUM_LIST-1] = age_data.len;

  // walker
  logic active_r;
  logic active_nxt;
  logic [COUNT_W-1:0] remain_r;
  logic [COUNT_W-1:0] remain_nxt;
  logic [PTR_W-1:0] addr_r;
  logic [PTR_W-1:0] addr_nxt;
  logic pend_r;
  logic [PTR_W-1:0] pend_ptr_r;
  logic [LIST_W-1:0] list_r;
  logic [CTX_W-1:0] ctx_r;
  logic [RANK_W-1:0] rank_r;
  logic [TAG_W-1:0] tag_r;
  logic any_src_r;
  logic [TAG_W-1:0] mask_r;
  logic over_r;
  logic over_nxt;
  logic [COUNT_W-1:0] start_len;
  logic found_r;
  logic found_nxt;
  logic cur_active;
  logic [COUNT_W-1:0] cur_remain;
  logic [PTR_W-1:0] cur_addr;
  logic cur_found;
  logic hit;
  logic capture;
  logic walk_read;
  key_t rd_key;
  logic [NUM_LIST-1:0][PTR_W-1:0] rd_prev;
  logic [NUM_LIST-1:0][PTR_W-1:0] rd_next;

  // an age list walk reads at most AGE_WALK_LIMIT headers
  assign start_len = o_bin_len[i_walk_list];
  assign over_nxt  = i_walk_start ? ((i_walk_list == LIST_W'(NUM_LIST - 1)) &&
                                     (32'(start_len) > AGE_WALK_LIMIT)) : over_r;

  always_comb begin
    if (i_walk_start) begin
      cur_active = (start_len != '0);
      cur_remain = over_nxt ? COUNT_W'(AGE_WALK_LIMIT) : start_len;
      cur_addr   = o_bin_head[i_walk_list];
      cur_found  = 1'b0;
    end else begin
      cur_active = active_r;
      cur_remain = remain_r;
      cur_addr   = addr_r;
      cur_found  = found_r;
    end
  end

  // compare of the entry read in the previous cycle, tag under the post's mask
  always_comb begin
    hit = pend_r && (rd_key.ctx == ctx_r) && (((rd_key.tag ^ tag_r) & ~mask_r) == '0);
    if (!any_src_r) begin
      hit = hit && (rd_key.rank == rank_r);
    end
  end

  assign capture = hit && !found_r;
  assign found_nxt = cur_found || capture;
  assign addr_nxt = pend_r ? rd_next[list_r] : cur_addr;
  // the read does not wait for the compare, and the one issued at a match is not used
  // At a start the count is not tested: a list that is not empty has one read left,
  // and the limit stays off the read enable.
  assign walk_read = cur_active && i_walk_window && (i_walk_start || (remain_r != '0)) &&
      !cur_found;
  assign active_nxt = cur_active && !found_nxt;
  assign remain_nxt = walk_read ? cur_remain - 1'b1 : cur_remain;
  assign o_walk_more = active_nxt && (remain_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      remain_r <= '0;
      pend_r   <= 1'b0;
      found_r  <= 1'b0;
      over_r   <= 1'b0;
    end else begin
      active_r <= active_nxt;
      remain_r <= remain_nxt;
      pend_r   <= walk_read;
      found_r  <= found_nxt;
      over_r   <= over_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= addr_nxt;
    if (walk_read) begin
      pend_ptr_r <= addr_nxt;
    end
    if (i_walk_start) begin
      list_r    <= i_walk_list;
      ctx_r     <= i_walk_ctx;
      rank_r    <= i_walk_rank;
      tag_r     <= i_walk_tag;
      any_src_r <= i_walk_any_src;
      mask_r    <= i_walk_mask;
    end
  end

  // candidate, with the pointer writes of the operation ahead forwarded
  // The operation ahead writes at the end of the frame in which this walk reads,
  // so a pointer word of the candidate can change after it was read.
  logic [PTR_W-1:0] cand_ptr_r;
  logic [PTR_W-1:0] cand_ptr_nxt;
  key_t cand_key_r;
  logic [NUM_LIST-1:0][PTR_W-1:0] cand_prev_r;
  logic [NUM_LIST-1:0][PTR_W-1:0] cand_prev_nxt;
  logic [NUM_LIST-1:0][PTR_W-1:0] cand_next_r;
  logic [NUM_LIST-1:0][PTR_W-1:0] cand_next_nxt;

  always_comb begin
    cand_ptr_nxt  = capture ? pend_ptr_r : cand_ptr_r;
    cand_prev_nxt = capture ? rd_prev : cand_prev_r;
    cand_next_nxt = capture ? rd_next : cand_next_r;
    for (int l = 0; l < NUM_LIST; l++) begin
      if (i_prev_wr_en[l] && (i_prev_wr_ptr[l] == cand_ptr_nxt)) begin
        cand_prev_nxt[l] = i_prev_wr_data[l];
      end
      if (i_next_wr_en[l] && (i_next_wr_ptr[l] == cand_ptr_nxt)) begin
        cand_next_nxt[l] = i_next_wr_data[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_ptr_r  <= cand_ptr_nxt;
    cand_prev_r <= cand_prev_nxt;
    cand_next_r <= cand_next_nxt;
    if (capture) begin
      cand_key_r <= rd_key;
    end
  end

  assign o_cand_found = found_r;
  assign o_walk_over  = over_r;
  assign o_cand_ptr   = cand_ptr_r;
  assign o_cand_ctx   = cand_key_r.ctx;
  assign o_cand_rank  = cand_key_r.rank;
  assign o_cand_tag   = cand_key_r.tag;
  assign o_cand_stamp = cand_key_r.stamp;
  assign o_cand_prev  = cand_prev_r;
  assign o_cand_next  = cand_next_r;

  // purge reads share the entry arrays in slot 0
  logic [PTR_W-1:0] read_addr;

  assign read_addr = i_purge_rd_en ? i_purge_rd_ptr : addr_nxt;
  assign o_purge_ctx = rd_key.ctx;
  assign o_purge_rank = rd_key.rank;
  assign o_purge_tag = rd_key.tag;
  assign o_purge_prev = rd_prev;
  assign o_purge_next = rd_next;

  // key store
  key_t key_wdata;

  assign key_wdata = key_t'{
          ctx: i_key_wr_ctx,
          rank: i_key_wr_rank,
          tag: i_key_wr_tag,
          stamp: i_key_wr_stamp
      };

  brg_ram_1p #(
      .DEPTH(UNEXP_ENTRIES),
      .WIDTH(KEY_W)
  ) u_key (
      .i_clk  (i_clk),
      .i_en   (walk_read || i_purge_rd_en || i_key_wr_en),
      .i_we   (i_key_wr_en),
      .i_addr (i_key_wr_en ? i_key_wr_ptr : read_addr),
      .i_wdata(key_wdata),
      .o_rdata(rd_key)
  );

  // pointer arrays, prev and next of every list apart
  for (genvar l = 0; l < NUM_LIST; l++) begin : g_list
    brg_ram_1p #(
        .DEPTH(UNEXP_ENTRIES),
        .WIDTH(PTR_W)
    ) u_prev (
        .i_clk  (i_clk),
        .i_en   (walk_read || i_purge_rd_en || i_prev_wr_en[l]),
        .i_we   (i_prev_wr_en[l]),
        .i_addr (i_prev_wr_en[l] ? i_prev_wr_ptr[l] : read_addr),
        .i_wdata(i_prev_wr_data[l]),
        .o_rdata(rd_prev[l])
    );

    brg_ram_1p #(
        .DEPTH(UNEXP_ENTRIES),
        .WIDTH(PTR_W)
    ) u_next (
        .i_clk  (i_clk),
        .i_en   (walk_read || i_purge_rd_en || i_next_wr_en[l]),
        .i_we   (i_next_wr_en[l]),
        .i_addr (i_next_wr_en[l] ? i_next_wr_ptr[l] : read_addr),
        .i_wdata(i_next_wr_data[l]),
        .o_rdata(rd_next[l])
    );
  end

  // free list
  // The pointer of the next allocation leaves from a register, so that the free
  // list select stays off the key, prev and next write ports. No allocation or free
  // falls in the cycle before an allocation, so the register is current when taken.
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] alloc_ptr_r;

  brg_free_list #(
      .DEPTH(UNEXP_ENTRIES)
  ) u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(o_alloc_valid),
      .o_alloc_idx  (alloc_ptr),
      .i_alloc      (i_alloc_en),
      .i_free       (i_free_en),
      .i_free_idx   (i_free_ptr),
      .o_free_count (o_free_count)
  );

  always_ff @(posedge i_clk) begin
    alloc_ptr_r <= alloc_ptr;
  end

  assign o_alloc_ptr = alloc_ptr_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_purge_rd_en |-> !walk_read && !i_key_wr_en && (i_prev_wr_en == '0) && (i_next_wr_en == '0))
  else $error("brg_munexp: purge read meets a walk read or a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(walk_read && (i_key_wr_en || (|i_prev_wr_en) || (|i_next_wr_en))))
  else $error("brg_munexp: walk read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_start |-> !pend_r)
  else $error("brg_munexp: walk start with a read in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(remain_r) <= AGE_WALK_LIMIT || !over_r)
  else $error("brg_munexp: age walk past its limit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_en |-> o_alloc_valid)
  else $error("brg_munexp: allocation from an empty store");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !(|i_bin_wr_en))
  else $error("brg_munexp: bin write during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_en && i_free_en))
  else $error("brg_munexp: allocation and free in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_en |-> alloc_ptr_r == alloc_ptr)
  else $error("brg_munexp: allocation from a pointer register one cycle old");

endmodule
