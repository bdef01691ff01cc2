module tb_fifo_check #(
    parameter int USE_RAM = 0,
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int SEED_SALT = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_enable,
    input  int unsigned i_seed,
    output int          o_errors,
    output int          o_pops,
    output int          o_full_cycles,
    output int          o_stall_cycles
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  if (USE_RAM != 0) begin : g_ram
    brg_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data),
        .o_count     (count)
    );
  end else begin : g_flop
    brg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data),
        .o_count     (count)
    );
  end

  // xorshift stimulus, independent of the simulator's generator
  int unsigned state;
  int unsigned push_percent;
  int unsigned pop_percent;
  int cycle;
  logic [WIDTH-1:0] model[$];
  logic started;

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  initial begin
    o_errors = 0;
    o_pops = 0;
    o_full_cycles = 0;
    o_stall_cycles = 0;
    started = 1'b0;
    cycle = 0;
    push_percent = 50;
    pop_percent = 50;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
  end

  task automatic fail(input string what);
    o_errors++;
    $display("FAIL: %m cycle %0d: %s", cycle, what);
  endtask

  always @(posedge i_clk) begin
    if (!started && i_enable) begin
      state = i_seed * 32'h9e37_79b9 + SEED_SALT;
      if (state == 0) state = 1;
      started = 1'b1;
    end

    if (!i_rst_n) begin
      model.delete();
    end else if (started) begin
      cycle++;

      // outputs against the model
      if (pop_valid !== (model.size() != 0)) begin
        fail($sformatf("pop_valid %0b with %0d entries", pop_valid, model.size()));
      end
      if (push_ready !== (model.size() < DEPTH)) begin
        fail($sformatf("push_ready %0b with %0d entries", push_ready, model.size()));
      end
      if (int'(count) != model.size()) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (model.size() == DEPTH) o_full_cycles++;
      if (pop_valid && !pop_ready) o_stall_cycles++;

      // transfers
      if (pop_valid && pop_ready && model.size() != 0) begin
        if (pop_data !== model[0]) begin
          fail($sformatf("pop data %h, expected %h", pop_data, model[0]));
        end
        void'(model.pop_front());
        o_pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end

    // next stimulus, with phases that favour filling, draining or streaming
    if (started) begin
      if (next_random() % 64 == 0) begin
        case (next_random() % 4)
          0: begin
            push_percent <= 90;
            pop_percent  <= 20;
          end
          1: begin
            push_percent <= 20;
            pop_percent  <= 90;
          end
          2: begin
            push_percent <= 100;
            pop_percent  <= 100;
          end
          default: begin
            push_percent <= 50;
            pop_percent  <= 50;
          end
        endcase
      end
      push_valid <= (next_random() % 100) < push_percent;
      pop_ready  <= (next_random() % 100) < pop_percent;
      push_data  <= WIDTH'({next_random(), next_random()});
    end
  end

endmodule
