module brg_mpost
  import brg_pkg::*;
#(
    parameter  int POSTED_ENTRIES = brg_pkg::POSTED_ENTRIES,
    parameter  int MATCH_BINS     = brg_pkg::MATCH_BINS,
    parameter  int CHAIN_LIMIT    = brg_pkg::CHAIN_LIMIT,
    localparam int NUM_INDEX      = 4,
    localparam int BANK_W         = 2,
    localparam int BANK_ENTRIES   = POSTED_ENTRIES / NUM_INDEX,
    localparam int BANK_ADDR_W    = (BANK_ENTRIES > 1) ? $clog2(BANK_ENTRIES) : 1,
    localparam int PTR_W          = BANK_W + BANK_ADDR_W,
    localparam int BIN_IDX_W      = (MATCH_BINS > 1) ? $clog2(MATCH_BINS) : 1,
    localparam int LEN_W          = $clog2(CHAIN_LIMIT + 1),
    localparam int FREE_W         = $clog2(BANK_ENTRIES + 1)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    output logic                                                   o_init_done,
    // bin reads, data in the next cycle
    input  logic                                                   i_bin_rd_en,
    input  logic [               NUM_INDEX-1:0][    BIN_IDX_W-1:0] i_bin_rd_bin,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_bin_head,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_bin_tail,
    output logic [               NUM_INDEX-1:0][        LEN_W-1:0] o_bin_len,
    // bin writes
    input  logic [               NUM_INDEX-1:0]                    i_bin_wr_en,
    input  logic [               NUM_INDEX-1:0][    BIN_IDX_W-1:0] i_bin_wr_bin,
    input  logic [               NUM_INDEX-1:0][        PTR_W-1:0] i_bin_wr_head,
    input  logic [               NUM_INDEX-1:0][        PTR_W-1:0] i_bin_wr_tail,
    input  logic [               NUM_INDEX-1:0][        LEN_W-1:0] i_bin_wr_len,
    // chain walks, started in the cycle after the bin read
    input  logic                                                   i_walk_start,
    input  logic [               NUM_INDEX-1:0]                    i_walk_mask,
    input  logic                                                   i_walk_window,
    input  logic [                   CTX_W-1:0]                    i_walk_ctx,
    input  logic [                  RANK_W-1:0]                    i_walk_rank,
    input  logic [                   TAG_W-1:0]                    i_walk_tag,
    input  logic [                   TAG_W-1:0]                    i_walk_tag_mask,
    input  logic                                                   i_walk_by_cookie,
    input  logic [           POST_COOKIE_W-1:0]                    i_walk_cookie,
    output logic                                                   o_walk_more,
    output logic [               NUM_INDEX-1:0]                    o_cand_found,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_cand_ptr,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_cand_prev,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_cand_next,
    output logic [               NUM_INDEX-1:0]                    o_cand_head,
    output logic [               NUM_INDEX-1:0]                    o_cand_tail,
    output logic [               NUM_INDEX-1:0][        SEQ_W-1:0] o_cand_seq,
    output logic [               NUM_INDEX-1:0][POST_COOKIE_W-1:0] o_cand_cookie,
    // purge read of one entry
    input  logic                                                   i_purge_rd_en,
    input  logic [                   PTR_W-1:0]                    i_purge_rd_ptr,
    output logic [                   CTX_W-1:0]                    o_purge_ctx,
    output logic [                   PTR_W-1:0]                    o_purge_next,
    // entry writes
    input  logic                                                   i_key_wr_en,
    input  logic [                   PTR_W-1:0]                    i_key_wr_ptr,
    input  logic [                   CTX_W-1:0]                    i_key_wr_ctx,
    input  logic [                  RANK_W-1:0]                    i_key_wr_rank,
    input  logic [                   TAG_W-1:0]                    i_key_wr_tag,
    input  logic [                   TAG_W-1:0]                    i_key_wr_mask,
    input  logic [                   SEQ_W-1:0]                    i_key_wr_seq,
    input  logic [           POST_COOKIE_W-1:0]                    i_key_wr_cookie,
    input  logic                                                   i_next_wr_en,
    input  logic [                   PTR_W-1:0]                    i_next_wr_ptr,
    input  logic [                   PTR_W-1:0]                    i_next_wr_data,
    // entry allocation, a place per index
    output logic [               NUM_INDEX-1:0]                    o_place_valid,
    output logic [               NUM_INDEX-1:0][        PTR_W-1:0] o_place_ptr,
    input  logic                                                   i_alloc_en,
    input  logic [                   PTR_W-1:0]                    i_alloc_ptr,
    input  logic                                                   i_free_en,
    input  logic [                   PTR_W-1:0]                    i_free_ptr,
    output logic [$clog2(POSTED_ENTRIES+1)-1:0]                    o_free_count
);

  localparam int BIN_DATA_W = 2 * PTR_W + LEN_W;
  localparam int ENTRY_W = CTX_W + RANK_W + 2 * TAG_W + SEQ_W + POST_COOKIE_W;
  localparam int TOTAL_FREE_W = $clog2(POSTED_ENTRIES + 1);

  typedef struct packed {
    logic [PTR_W-1:0] head;
    logic [PTR_W-1:0] tail;
    logic [LEN_W-1:0] len;
  } bin_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [RANK_W-1:0]        rank;
    logic [TAG_W-1:0]         tag;
    logic [TAG_W-1:0]         mask;
    logic [SEQ_W-1:0]         seq;
    logic [POST_COOKIE_W-1:0] cookie;
  } entry_t;

  // init sweep of the bin tables
  logic sweep_r;
  logic [BIN_IDX_W-1:0] sweep_bin_r;
  logic sweep_last;

  assign sweep_last = (sweep_bin_r == BIN_IDX_W'(MATCH_BINS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= 1'b1;
      sweep_bin_r <= '0;
    end else if (sweep_r) begin
      sweep_bin_r <= sweep_bin_r + 1'b1;
      if (sweep_last) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweep_r;

  // bin tables
  // Every macro of a table takes its write from the registers of a write stage, one
  // cycle after the write ports. A read in the cycle of that registered write gets
  // the old word from the macro, so it takes the registered word instead.
  for (genvar i = 0; i < NUM_INDEX; i++) begin : g_bin
    bin_t wr_data;
    bin_t rd_data;
    logic wr_en;
    logic wr_en_r;
    logic [BIN_IDX_W-1:0] wr_bin_r;
    bin_t wr_data_r;
    logic bypass_r;
    bin_t bypass_data_r;
    bin_t bin_data;

    assign wr_en = sweep_r || i_bin_wr_en[i];
    assign wr_data = sweep_r ? '0 : bin_t'{
            head: i_bin_wr_head[i],
            tail: i_bin_wr_tail[i],
            len: i_bin_wr_len[i]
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
        wr_bin_r  <= sweep_r ? sweep_bin_r : i_bin_wr_bin[i];
        wr_data_r <= wr_data;
      end
    end

    brg_ram_2p #(
        .DEPTH(MATCH_BINS),
        .WIDTH(BIN_DATA_W)
    ) u_bins (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_bin_r),
        .i_wr_data(wr_data_r),
        .i_rd_en  (i_bin_rd_en),
        .i_rd_addr(i_bin_rd_bin[i]),
        .o_rd_data(rd_data)
    );

    // bypass of the registered write
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r <= 1'b0;
      end else if (i_bin_rd_en) begin
        bypass_r <= wr_en_r && (wr_bin_r == i_bin_rd_bin[i]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_bin_rd_en) begin
        bypass_data_r <= wr_data_r;
      end
    end

    assign bin_data = bypass_r ? bypass_data_r : rd_data;
    assign o_bin_head[i] = bin_data.head;
    assign o_bin_tail[i] = bin_data.tail;
    assign o_bin_len[i] = bin_data.len;
  end

  // walkers, one per index
  logic [NUM_INDEX-1:0] walk_req;
  logic [NUM_INDEX-1:0][PTR_W-1:0] walk_req_ptr;
  logic [NUM_INDEX-1:0] walk_grant;
  logic [NUM_INDEX-1:0][PTR_W-1:0] walk_pend_ptr;
  logic [NUM_INDEX-1:0] walk_more;
  entry_t [NUM_INDEX-1:0] bank_entry;
  logic [NUM_INDEX-1:0][PTR_W-1:0] bank_next;

  for (genvar i = 0; i < NUM_INDEX; i++) begin : g_walk
    logic [BANK_W-1:0] pend_bank;

    assign pend_bank = walk_pend_ptr[i][PTR_W-1-:BANK_W];

    brg_mpost_walk #(
        .PTR_W       (PTR_W),
        .LEN_W       (LEN_W),
        .COMPARE_RANK((i == 0) || (i == 2)),
        .COMPARE_TAG ((i == 0) || (i == 1)),
        .MASKED_TAG  ((i == 2) || (i == 3))
    ) u_walk (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_start      (i_walk_start),
        .i_enable     (i_walk_mask[i]),
        .i_head       (o_bin_head[i]),
        .i_len        (o_bin_len[i]),
        .i_ctx        (i_walk_ctx),
        .i_rank       (i_walk_rank),
        .i_tag        (i_walk_tag),
        .i_mask       (i_walk_tag_mask),
        .i_by_cookie  (i_walk_by_cookie),
        .i_cookie     (i_walk_cookie),
        .i_window     (i_walk_window),
        .o_req        (walk_req[i]),
        .o_req_ptr    (walk_req_ptr[i]),
        .i_grant      (walk_grant[i]),
        .o_pend_ptr   (walk_pend_ptr[i]),
        .i_rd_ctx     (bank_entry[pend_bank].ctx),
        .i_rd_rank    (bank_entry[pend_bank].rank),
        .i_rd_tag     (bank_entry[pend_bank].tag),
        .i_rd_mask    (bank_entry[pend_bank].mask),
        .i_rd_seq     (bank_entry[pend_bank].seq),
        .i_rd_cookie  (bank_entry[pend_bank].cookie),
        .i_rd_next    (bank_next[pend_bank]),
        .o_more       (walk_more[i]),
        .o_found      (o_cand_found[i]),
        .o_cand_ptr   (o_cand_ptr[i]),
        .o_cand_prev  (o_cand_prev[i]),
        .o_cand_next  (o_cand_next[i]),
        .o_cand_head  (o_cand_head[i]),
        .o_cand_tail  (o_cand_tail[i]),
        .o_cand_seq   (o_cand_seq[i]),
        .o_cand_cookie(o_cand_cookie[i])
    );
  end

  assign o_walk_more = |walk_more;

  // per-bank arbitration, lowest index first
  // Walkers meet in one bank only when an overflow placed a chain's entries
  // outside its own bank. A loser keeps its pointer and retries in the next cycle.
  logic [NUM_INDEX-1:0][NUM_INDEX-1:0] bank_req;
  logic [NUM_INDEX-1:0][NUM_INDEX-1:0] bank_grant;

  always_comb begin
    for (int b = 0; b < NUM_INDEX; b++) begin
      for (int i = 0; i < NUM_INDEX; i++) begin
        bank_req[b][i] = walk_req[i] && (walk_req_ptr[i][PTR_W-1-:BANK_W] == BANK_W'(b));
      end
      bank_grant[b] = bank_req[b] & (~bank_req[b] + 1'b1);
    end
    for (int i = 0; i < NUM_INDEX; i++) begin
      walk_grant[i] = 1'b0;
      for (int b = 0; b < NUM_INDEX; b++) begin
        walk_grant[i] = walk_grant[i] | bank_grant[b][i];
      end
    end
  end

  // banks, key and next arrays read together
  for (genvar b = 0; b < NUM_INDEX; b++) begin : g_bank
    logic read_en;
    logic [BANK_ADDR_W-1:0] read_addr;
    logic key_write;
    logic next_write;
    logic key_en;
    logic next_en;
    logic [BANK_ADDR_W-1:0] key_addr;
    logic [BANK_ADDR_W-1:0] next_addr;
    entry_t key_wdata;

    always_comb begin
      read_en   = 1'b0;
      read_addr = '0;
      for (int i = 0; i < NUM_INDEX; i++) begin
        if (bank_grant[b][i]) begin
          read_en   = 1'b1;
          read_addr = walk_req_ptr[i][BANK_ADDR_W-1:0];
        end
      end
      if (i_purge_rd_en && (i_purge_rd_ptr[PTR_W-1-:BANK_W] == BANK_W'(b))) begin
        read_en   = 1'b1;
        read_addr = i_purge_rd_ptr[BANK_ADDR_W-1:0];
      end
    end

    assign key_write = i_key_wr_en && (i_key_wr_ptr[PTR_W-1-:BANK_W] == BANK_W'(b));
    assign next_write = i_next_wr_en && (i_next_wr_ptr[PTR_W-1-:BANK_W] == BANK_W'(b));
    assign key_en = read_en || key_write;
    assign next_en = read_en || next_write;
    assign key_addr = key_write ? i_key_wr_ptr[BANK_ADDR_W-1:0] : read_addr;
    assign next_addr = next_write ? i_next_wr_ptr[BANK_ADDR_W-1:0] : read_addr;
    assign key_wdata = entry_t'{
            ctx: i_key_wr_ctx,
            rank: i_key_wr_rank,
            tag: i_key_wr_tag,
            mask: i_key_wr_mask,
            seq: i_key_wr_seq,
            cookie: i_key_wr_cookie
        };

    brg_ram_1p #(
        .DEPTH(BANK_ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_key (
        .i_clk  (i_clk),
        .i_en   (key_en),
        .i_we   (key_write),
        .i_addr (key_addr),
        .i_wdata(key_wdata),
        .o_rdata(bank_entry[b])
    );

    brg_ram_1p #(
        .DEPTH(BANK_ENTRIES),
        .WIDTH(PTR_W)
    ) u_next (
        .i_clk  (i_clk),
        .i_en   (next_en),
        .i_we   (next_write),
        .i_addr (next_addr),
        .i_wdata(i_next_wr_data),
        .o_rdata(bank_next[b])
    );

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_en && (key_write || next_write)))
    else $error("brg_mpost: bank %0d read and written in one cycle", b);
  end

  // purge read data
  logic [BANK_W-1:0] purge_bank_r;

  always_ff @(posedge i_clk) begin
    if (i_purge_rd_en) begin
      purge_bank_r <= i_purge_rd_ptr[PTR_W-1-:BANK_W];
    end
  end

  assign o_purge_ctx  = bank_entry[purge_bank_r].ctx;
  assign o_purge_next = bank_next[purge_bank_r];

  // free lists, one per bank
  logic [NUM_INDEX-1:0] free_alloc_valid;
  logic [NUM_INDEX-1:0][BANK_ADDR_W-1:0] free_alloc_idx;
  logic [NUM_INDEX-1:0][FREE_W-1:0] free_count;
  logic [BANK_W-1:0] most_free;
  logic [TOTAL_FREE_W-1:0] free_total_r;
  logic [TOTAL_FREE_W-1:0] free_total_nxt;

  for (genvar b = 0; b < NUM_INDEX; b++) begin : g_free
    brg_free_list #(
        .DEPTH(BANK_ENTRIES)
    ) u_free (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_alloc_valid(free_alloc_valid[b]),
        .o_alloc_idx  (free_alloc_idx[b]),
        .i_alloc      (i_alloc_en && (i_alloc_ptr[PTR_W-1-:BANK_W] == BANK_W'(b))),
        .i_free       (i_free_en && (i_free_ptr[PTR_W-1-:BANK_W] == BANK_W'(b))),
        .i_free_idx   (i_free_ptr[BANK_ADDR_W-1:0]),
        .o_free_count (free_count[b])
    );
  end

  // bank with most free entries, lowest index on a tie
  // It is chosen from the counts of the next cycle, with this cycle's allocation
  // and free applied, and registered, so that it is never behind the allocation
  // that emptied the previous choice and the compares stay off the append path.
  logic [NUM_INDEX-1:0][FREE_W-1:0] count_nxt;
  logic [BANK_W-1:0] most_free_nxt;
  logic [BANK_W-1:0] pair_low;
  logic [BANK_W-1:0] pair_high;

  always_comb begin
    for (int b = 0; b < NUM_INDEX; b++) begin
      count_nxt[b] = free_count[b];
      if (i_alloc_en && (i_alloc_ptr[PTR_W-1-:BANK_W] == BANK_W'(b))) begin
        count_nxt[b] = free_count[b] - 1'b1;
      end
      if (i_free_en && (i_free_ptr[PTR_W-1-:BANK_W] == BANK_W'(b))) begin
        count_nxt[b] = free_count[b] + 1'b1;
      end
    end
    pair_low = (count_nxt[1] > count_nxt[0]) ? 2'd1 : 2'd0;
    pair_high = (count_nxt[3] > count_nxt[2]) ? 2'd3 : 2'd2;
    most_free_nxt = (count_nxt[pair_high] > count_nxt[pair_low]) ? pair_high : pair_low;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      most_free <= '0;
    end else begin
      most_free <= most_free_nxt;
    end
  end

  always_comb begin
    free_total_nxt = '0;
    for (int b = 0; b < NUM_INDEX; b++) begin
      free_total_nxt = free_total_nxt + TOTAL_FREE_W'(free_count[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_total_r <= TOTAL_FREE_W'(POSTED_ENTRIES);
    end else begin
      free_total_r <= free_total_nxt;
    end
  end

  assign o_free_count = free_total_r;

  // place of an append: own bank while it has room
  // The pointer leaves from a register, so that the free list selects stay off the
  // key and next write ports. No allocation or free falls in the cycle before an
  // allocation, so the register holds the current place when it is taken.
  logic [NUM_INDEX-1:0][PTR_W-1:0] place_ptr;
  logic [NUM_INDEX-1:0][PTR_W-1:0] place_ptr_r;

  for (genvar i = 0; i < NUM_INDEX; i++) begin : g_place
    logic [BANK_W-1:0] bank;

    assign bank = free_alloc_valid[i] ? BANK_W'(i) : most_free;
    assign o_place_valid[i] = free_alloc_valid[bank];
    assign place_ptr[i] = {bank, free_alloc_idx[bank]};
  end

  always_ff @(posedge i_clk) begin
    place_ptr_r <= place_ptr;
  end

  assign o_place_ptr = place_ptr_r;

  // assertions
  for (genvar b = 0; b < NUM_INDEX; b++) begin : g_most_free_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count[most_free] >= free_count[b])
    else $error("brg_mpost: bank %0d has more free entries than the chosen bank", b);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_purge_rd_en |-> walk_req == '0)
  else $error("brg_mpost: purge read while a walk reads");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_en |-> free_alloc_valid[i_alloc_ptr[PTR_W-1-:BANK_W]] &&
      free_alloc_idx[i_alloc_ptr[PTR_W-1-:BANK_W]] == i_alloc_ptr[BANK_ADDR_W-1:0])
  else $error("brg_mpost: allocation of an entry that is not offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !(|i_bin_wr_en))
  else $error("brg_mpost: bin write during the init sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_en && i_free_en))
  else $error("brg_mpost: allocation and free in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_en |-> place_ptr_r == place_ptr)
  else $error("brg_mpost: allocation from a place register one cycle old");

endmodule
