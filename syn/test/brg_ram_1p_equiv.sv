module brg_ram_1p_equiv #(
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

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata_syn;
  logic [     WIDTH-1:0] rdata_ref;

  brg_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_syn (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata_syn)
  );

  brg_ref_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata_ref)
  );

  // stimulus and compare
  // Only reads of written addresses are compared, because both arrays start unknown.
  // Both outputs must hold between reads, so they are compared in every cycle.
  bit                    written  [    DEPTH];
  bit                    checking;
  logic [ADDR_WIDTH-1:0] hot      [HOT_ADDRS];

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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    hot[0] = '0;
    hot[1] = ADDR_WIDTH'(DEPTH - 1);
    for (int i = 2; i < HOT_ADDRS; i++) begin
      hot[i] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    wait (i_rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // operation just clocked
      if (en && !we) begin
        checking = written[addr];
        if (checking) begin
          o_reads++;
        end
      end
      if (en && we) begin
        written[addr] = 1'b1;
      end
      if (checking && rdata_syn !== rdata_ref) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("FAIL brg_ram_1p %0dx%0d cycle %0d: tiled %h, behavioral %h", DEPTH, WIDTH,
                   cycle, rdata_syn, rdata_ref);
        end
      end

      // next operation, writes first so that reads find data
      en   = ($urandom_range(7) != 0);
      we   = ($urandom_range(99) < ((cycle < CYCLES / 4) ? 80 : 40));
      addr = random_addr();
      for (int b = 0; b < WIDTH; b++) begin
        wdata[b] = 1'($urandom_range(1));
      end
    end

    o_done = 1'b1;
  end

endmodule
