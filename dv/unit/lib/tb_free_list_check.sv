module tb_free_list_check #(
    parameter int DEPTH = 8,
    parameter int SEED_SALT = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_enable,
    input  int unsigned i_seed,
    output int          o_errors,
    output int          o_allocs,
    output int          o_empty_cycles,
    output int          o_same_cycle
);

  localparam int IDX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic alloc_valid;
  logic [IDX_WIDTH-1:0] alloc_idx;
  logic alloc;
  logic free;
  logic [IDX_WIDTH-1:0] free_idx;
  logic [COUNT_WIDTH-1:0] free_count;

  brg_free_list #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_idx  (alloc_idx),
      .i_alloc      (alloc),
      .i_free       (free),
      .i_free_idx   (free_idx),
      .o_free_count (free_count)
  );

  int unsigned state;
  int unsigned alloc_percent;
  int unsigned free_percent;
  int cycle;
  bit held[DEPTH];
  int outstanding[$];
  logic started;

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  initial begin
    o_errors = 0;
    o_allocs = 0;
    o_empty_cycles = 0;
    o_same_cycle = 0;
    started = 1'b0;
    cycle = 0;
    alloc_percent = 50;
    free_percent = 50;
    alloc_wanted = 1'b0;
    free = 1'b0;
    free_idx = '0;
  end

  task automatic fail(input string what);
    o_errors++;
    $display("FAIL: %m cycle %0d: %s", cycle, what);
  endtask

  // alloc follows o_alloc_valid within the cycle, as a consumer would drive it
  logic alloc_wanted;
  assign alloc = alloc_wanted && alloc_valid;

  always @(posedge i_clk) begin
    int pick;
    int taken;
    if (!started && i_enable) begin
      state = i_seed * 32'h85eb_ca6b + SEED_SALT;
      if (state == 0) state = 1;
      started = 1'b1;
    end

    if (!i_rst_n) begin
      outstanding.delete();
      foreach (held[i]) held[i] = 1'b0;
    end else if (started) begin
      cycle++;

      // outputs against the model
      if (int'(free_count) != DEPTH - outstanding.size()) begin
        fail($sformatf("free count %0d, expected %0d", free_count, DEPTH - outstanding.size()));
      end
      if (alloc_valid !== (outstanding.size() < DEPTH)) begin
        fail($sformatf("alloc_valid %0b with %0d outstanding", alloc_valid, outstanding.size()));
      end
      if (outstanding.size() == DEPTH) o_empty_cycles++;

      // a free and an alloc of the same index in one cycle is caught here, because
      // the freed index is still held when the alloc is checked
      if (alloc) begin
        taken = int'(alloc_idx);
        if (taken >= DEPTH) begin
          fail($sformatf("index %0d out of range", taken));
        end else if (held[taken]) begin
          fail($sformatf("index %0d handed out twice", taken));
        end
        if (free) o_same_cycle++;
      end
      if (free) begin
        held[int'(free_idx)] = 1'b0;
        for (int i = 0; i < outstanding.size(); i++) begin
          if (outstanding[i] == int'(free_idx)) begin
            outstanding.delete(i);
            break;
          end
        end
      end
      if (alloc && taken < DEPTH) begin
        held[taken] = 1'b1;
        outstanding.push_back(taken);
        o_allocs++;
      end
    end

    // next stimulus
    if (started) begin
      if (next_random() % 128 == 0) begin
        case (next_random() % 3)
          0: begin
            alloc_percent <= 90;
            free_percent  <= 20;
          end
          1: begin
            alloc_percent <= 20;
            free_percent  <= 90;
          end
          default: begin
            alloc_percent <= 70;
            free_percent  <= 70;
          end
        endcase
      end
      alloc_wanted <= (next_random() % 100) < alloc_percent;
      if (i_rst_n && outstanding.size() != 0 && (next_random() % 100) < free_percent) begin
        pick = int'(next_random() % outstanding.size());
        free <= 1'b1;
        free_idx <= IDX_WIDTH'(outstanding[pick]);
      end else begin
        free <= 1'b0;
      end
    end else begin
      alloc_wanted <= 1'b0;
      free <= 1'b0;
    end
  end

endmodule
