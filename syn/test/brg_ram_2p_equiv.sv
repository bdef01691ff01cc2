module brg_ram_2p_equiv #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors,
    output int   o_reads
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int HOT_ADDRS = 8;

  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data_syn;
  logic [     WIDTH-1:0] rd_data_ref;

  brg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_syn (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data_syn)
  );

  brg_ref_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data_ref)
  );

  // stimulus and compare
  // Only reads of written addresses are compared, because both arrays start unknown.
  // A read of the address written on the same edge returns the old data in both.
  bit                    written      [    DEPTH];
  bit                    checking;
  int                    same_address;
  logic [ADDR_WIDTH-1:0] hot          [HOT_ADDRS];

  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return hot[$urandom_range(HOT_ADDRS-1)];
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_reads = 0;
    checking = 1'b0;
    same_address = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    hot[0] = '0;
    hot[1] = ADDR_WIDTH'(DEPTH - 1);
    for (int i = 2; i < HOT_ADDRS; i++) begin
      hot[i] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    wait (i_rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // operations just clocked, the read sees the array before the write
      if (rd_en) begin
        checking = written[rd_addr];
        if (checking) begin
          o_reads++;
        end
        if (checking && wr_en && wr_addr == rd_addr) begin
          same_address++;
        end
      end
      if (wr_en) begin
        written[wr_addr] = 1'b1;
      end
      if (checking && rd_data_syn !== rd_data_ref) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("FAIL brg_ram_2p %0dx%0d cycle %0d: tiled %h, behavioral %h", DEPTH, WIDTH,
                   cycle, rd_data_syn, rd_data_ref);
        end
      end

      // next operations
      wr_en   = ($urandom_range(99) < ((cycle < CYCLES / 4) ? 90 : 50));
      rd_en   = ($urandom_range(99) < 60);
      wr_addr = random_addr();
      rd_addr = ($urandom_range(15) == 0) ? wr_addr : random_addr();
      for (int b = 0; b < WIDTH; b++) begin
        wr_data[b] = 1'($urandom_range(1));
      end
    end

    if (same_address == 0) begin
      o_errors++;
      $display("FAIL brg_ram_2p %0dx%0d: no read met a write to its address", DEPTH, WIDTH);
    end
    o_done = 1'b1;
  end

endmodule
