module brg_ram_equiv_tb;

  // sizes chosen to cover depth and width tiling, padded columns, a depth that is not a
  // power of two, each 1R1W macro, and arrays small enough to stay in flops
  localparam int NUM_1P = 7;
  localparam int NUM_2P = 7;
  localparam int DEPTH_1P[NUM_1P] = '{4096, 192, 3000, 64, 1024, 64, 256};
  localparam int WIDTH_1P[NUM_1P] = '{13, 520, 40, 100, 13, 64, 512};
  localparam int DEPTH_2P[NUM_2P] = '{256, 192, 64, 1000, 64, 100, 32};
  localparam int WIDTH_2P[NUM_2P] = '{512, 520, 100, 50, 64, 50, 200};
  localparam int CYCLES = 20000;
  localparam int MIN_READS = CYCLES / 10;

  logic clk;
  logic rst_n;
  logic done  [NUM_1P+NUM_2P];
  int   errors[NUM_1P+NUM_2P];
  int   reads [NUM_1P+NUM_2P];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < NUM_1P; i++) begin : g_1p
    brg_ram_1p_equiv #(
        .DEPTH (DEPTH_1P[i]),
        .WIDTH (WIDTH_1P[i]),
        .CYCLES(CYCLES)
    ) u_pair (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_done  (done[i]),
        .o_errors(errors[i]),
        .o_reads (reads[i])
    );
  end

  for (genvar i = 0; i < NUM_2P; i++) begin : g_2p
    brg_ram_2p_equiv #(
        .DEPTH (DEPTH_2P[i]),
        .WIDTH (WIDTH_2P[i]),
        .CYCLES(CYCLES)
    ) u_pair (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .o_done  (done[NUM_1P+i]),
        .o_errors(errors[NUM_1P+i]),
        .o_reads (reads[NUM_1P+i])
    );
  end

  // verdict
  initial begin
    int total_errors;
    bit all_done;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int i = 0; i < NUM_1P + NUM_2P; i++) begin
        all_done &= done[i];
      end
    end

    total_errors = 0;
    for (int i = 0; i < NUM_1P + NUM_2P; i++) begin
      $display("%s %0dx%0d: %0d reads compared, %0d mismatches",
               (i < NUM_1P) ? "brg_ram_1p" : "brg_ram_2p",
               (i < NUM_1P) ? DEPTH_1P[i] : DEPTH_2P[i-NUM_1P],
               (i < NUM_1P) ? WIDTH_1P[i] : WIDTH_2P[i-NUM_1P], reads[i], errors[i]);
      total_errors += errors[i];
      if (reads[i] < MIN_READS) begin
        $display("FAIL pair %0d compared only %0d reads", i, reads[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #(20 * CYCLES + 1000);
    $display("FAIL time-out");
    $finish;
  end

endmodule
