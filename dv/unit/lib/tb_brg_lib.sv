module tb_brg_lib;

  localparam int RUN_CYCLES = 40000;
  localparam int RESET_AT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name;
  int unsigned seed;
  int errors;

  always #5 clk = ~clk;

  // fifo variants
  logic fifo_enable = 1'b0;
  logic fifo_ram_enable = 1'b0;
  logic free_list_enable = 1'b0;
  logic arb_enable = 1'b0;

  int fifo_errors[4];
  int fifo_pops[4];
  int fifo_full[4];
  int fifo_stall[4];

  tb_fifo_check #(
      .USE_RAM  (0),
      .WIDTH    (16),
      .DEPTH    (4),
      .SEED_SALT(11)
  ) u_fifo_4 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (fifo_enable),
      .i_seed        (seed),
      .o_errors      (fifo_errors[0]),
      .o_pops        (fifo_pops[0]),
      .o_full_cycles (fifo_full[0]),
      .o_stall_cycles(fifo_stall[0])
  );

  tb_fifo_check #(
      .USE_RAM  (0),
      .WIDTH    (8),
      .DEPTH    (3),
      .SEED_SALT(12)
  ) u_fifo_3 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (fifo_enable),
      .i_seed        (seed),
      .o_errors      (fifo_errors[1]),
      .o_pops        (fifo_pops[1]),
      .o_full_cycles (fifo_full[1]),
      .o_stall_cycles(fifo_stall[1])
  );

  tb_fifo_check #(
      .USE_RAM  (1),
      .WIDTH    (16),
      .DEPTH    (2),
      .SEED_SALT(13)
  ) u_fifo_ram_2 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (fifo_ram_enable),
      .i_seed        (seed),
      .o_errors      (fifo_errors[2]),
      .o_pops        (fifo_pops[2]),
      .o_full_cycles (fifo_full[2]),
      .o_stall_cycles(fifo_stall[2])
  );

  tb_fifo_check #(
      .USE_RAM  (1),
      .WIDTH    (32),
      .DEPTH    (13),
      .SEED_SALT(14)
  ) u_fifo_ram_13 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (fifo_ram_enable),
      .i_seed        (seed),
      .o_errors      (fifo_errors[3]),
      .o_pops        (fifo_pops[3]),
      .o_full_cycles (fifo_full[3]),
      .o_stall_cycles(fifo_stall[3])
  );

  // free list variants, flops and ram
  int free_errors[2];
  int free_allocs[2];
  int free_empty [2];
  int free_same  [2];

  tb_free_list_check #(
      .DEPTH    (8),
      .SEED_SALT(21)
  ) u_free_8 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (free_list_enable),
      .i_seed        (seed),
      .o_errors      (free_errors[0]),
      .o_allocs      (free_allocs[0]),
      .o_empty_cycles(free_empty[0]),
      .o_same_cycle  (free_same[0])
  );

  tb_free_list_check #(
      .DEPTH    (20),
      .SEED_SALT(22)
  ) u_free_20 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (free_list_enable),
      .i_seed        (seed),
      .o_errors      (free_errors[1]),
      .o_allocs      (free_allocs[1]),
      .o_empty_cycles(free_empty[1]),
      .o_same_cycle  (free_same[1])
  );

  // arbiter variants
  int arb_errors[3];
  int arb_takes [3];

  tb_rr_arb_check #(
      .N        (1),
      .SEED_SALT(31)
  ) u_arb_1 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(arb_enable),
      .i_seed  (seed),
      .o_errors(arb_errors[0]),
      .o_takes (arb_takes[0])
  );

  tb_rr_arb_check #(
      .N        (4),
      .SEED_SALT(32)
  ) u_arb_4 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(arb_enable),
      .i_seed  (seed),
      .o_errors(arb_errors[1]),
      .o_takes (arb_takes[1])
  );

  tb_rr_arb_check #(
      .N        (5),
      .SEED_SALT(33)
  ) u_arb_5 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(arb_enable),
      .i_seed  (seed),
      .o_errors(arb_errors[2]),
      .o_takes (arb_takes[2])
  );

  task automatic expect_activity(input string what, input int value, input int minimum);
    $display("%s: %0d", what, value);
    if (value < minimum) begin
      $display("FAIL: %s is %0d, below %0d", what, value, minimum);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "fifo_random": fifo_enable = 1'b1;
      "fifo_ram_random": fifo_ram_enable = 1'b1;
      "free_list_random": free_list_enable = 1'b1;
      "rr_arb_random": arb_enable = 1'b1;
      default: begin
        $display("FAIL: unknown test '%s'", test_name);
        $finish;
      end
    endcase

    // reset at start, then once in mid-traffic
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RUN_CYCLES - RESET_AT) @(posedge clk);

    case (test_name)
      "fifo_random": begin
        for (int i = 0; i < 2; i++) begin
          errors += fifo_errors[i];
          expect_activity($sformatf("fifo %0d pops", i), fifo_pops[i], RUN_CYCLES / 8);
          expect_activity($sformatf("fifo %0d full cycles", i), fifo_full[i], 100);
          expect_activity($sformatf("fifo %0d stalled pop cycles", i), fifo_stall[i], 100);
        end
      end
      "fifo_ram_random": begin
        for (int i = 2; i < 4; i++) begin
          errors += fifo_errors[i];
          expect_activity($sformatf("fifo %0d pops", i), fifo_pops[i], RUN_CYCLES / 8);
          expect_activity($sformatf("fifo %0d full cycles", i), fifo_full[i], 100);
          expect_activity($sformatf("fifo %0d stalled pop cycles", i), fifo_stall[i], 100);
        end
      end
      "free_list_random": begin
        for (int i = 0; i < 2; i++) begin
          errors += free_errors[i];
          expect_activity($sformatf("free list %0d allocs", i), free_allocs[i], RUN_CYCLES / 8);
          expect_activity($sformatf("free list %0d exhausted cycles", i), free_empty[i], 100);
          expect_activity($sformatf("free list %0d alloc with free", i), free_same[i], 100);
        end
      end
      default: begin
        for (int i = 0; i < 3; i++) begin
          errors += arb_errors[i];
          expect_activity($sformatf("arbiter %0d takes", i), arb_takes[i], RUN_CYCLES / 8);
        end
      end
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
