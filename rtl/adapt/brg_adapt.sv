module brg_adapt
  import brg_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // weights and port enables only
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                        i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_PORTS-1:0]                        i_link_up,
    // from each egress, all registered there
    input  logic [NUM_PORTS-1:0][             7:0]      i_egr_depth,
    input  logic [NUM_PORTS-1:0][    CREDIT_W+1:0]      i_egr_missing,
    input  logic [NUM_PORTS-1:0]                        i_egr_cr_ready,
    input  logic [NUM_PORTS-1:0][      HINT_W-1:0]      i_egr_hint,
    input  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][7:0] i_egr_room,
    input  logic [NUM_PORTS-1:0]                        i_egr_ack_room,
    // packet port choice for brg_host_tx, result the next cycle
    input  logic                                        i_req_valid,
    input  logic [     VC_W-1:0]                        i_req_vc,
    input  logic [          6:0]                        i_req_flits,
    output logic                                        o_sel_valid,
    output logic [   PORT_W-1:0]                        o_sel_port,
    output logic [NUM_PORTS-1:0]                        o_port_down,
    // ack record port choices for brg_e2e, lane 0 the best and lane 1 the next
    output logic [          1:0]                        o_ack_port_valid,
    output logic [          1:0][      PORT_W-1:0]      o_ack_port
);

  localparam int WEIGHT_W = 4;
  localparam int MISS_W = CREDIT_W + 2;
  localparam int TERM_W = MISS_W + (1 << WEIGHT_W) - 1;
  localparam int COST_W = TERM_W + 2;
  localparam int DVC_W = $clog2(NUM_DATA_VCS);

  // registered inputs, shifted on the way in
  logic [NUM_PORTS-1:0][TERM_W-1:0] depth_term_r;
  logic [NUM_PORTS-1:0][TERM_W-1:0] miss_term_r;
  logic [NUM_PORTS-1:0][TERM_W-1:0] hint_term_r;
  logic [NUM_PORTS-1:0] usable_r;
  logic [NUM_PORTS-1:0] down_r;

  // cost sum and pairwise order
  logic [NUM_PORTS-1:0][COST_W-1:0] cost_r;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] less_r;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] equal_r;

  // selection
  logic [NUM_PORTS-1:0] req_ok;
  logic [NUM_PORTS-1:0] ack_ok;
  logic [NUM_PORTS-1:0] req_win;
  logic [NUM_PORTS-1:0] ack_win;
  logic [NUM_PORTS-1:0] ack_next;
  logic [PORT_W-1:0] req_port;
  logic [PORT_W-1:0] ack_port;
  logic [PORT_W-1:0] ack_next_port;
  logic [PORT_W-1:0] sel_ptr_r;
  logic [PORT_W-1:0] ack_ptr_r;
  logic sel_valid_r;
  logic [PORT_W-1:0] sel_port_r;
  logic [1:0] ack_valid_r;
  logic [1:0][PORT_W-1:0] ack_port_r;

  // rank of a port in the rotation that starts at the pointer
  function automatic logic [PORT_W-1:0] rotate_rank(input logic [PORT_W-1:0] port,
                                                    input logic [PORT_W-1:0] ptr);
    if (port >= ptr) begin
      rotate_rank = port - ptr;
    end else begin
      rotate_rank = PORT_W'(32'(port) + NUM_PORTS - 32'(ptr));
    end
  endfunction

  // the cheapest port among those allowed, ties to the first in rotation order
  function automatic logic [NUM_PORTS-1:0] pick(
      input logic [NUM_PORTS-1:0] allowed, input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] less,
      input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] equal, input logic [PORT_W-1:0] ptr);
    logic beats;
    for (int i = 0; i < NUM_PORTS; i++) begin
      pick[i] = allowed[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (j != i) begin
          beats = less[i][j] ||
              (equal[i][j] && (rotate_rank(PORT_W'(i), ptr) < rotate_rank(PORT_W'(j), ptr)));
          if (allowed[j] && !beats) begin
            pick[i] = 1'b0;
          end
        end
      end
    end
  endfunction

  // The port that exactly one allowed port beats, found beside the winner
  // rather than after it, so the second choice adds no depth to the first.
  function automatic logic [NUM_PORTS-1:0] pick_next(
      input logic [NUM_PORTS-1:0] allowed, input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] less,
      input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] equal, input logic [PORT_W-1:0] ptr);
    logic beats;
    logic [PORT_W:0] ahead;
    for (int i = 0; i < NUM_PORTS; i++) begin
      ahead = '0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (j != i) begin
          beats = less[i][j] ||
              (equal[i][j] && (rotate_rank(PORT_W'(i), ptr) < rotate_rank(PORT_W'(j), ptr)));
          if (allowed[j] && !beats) begin
            ahead = ahead + 1'b1;
          end
        end
      end
      pick_next[i] = allowed[i] && ahead == (PORT_W + 1)'(1);
    end
  endfunction

  function automatic logic [PORT_W-1:0] port_index(input logic [NUM_PORTS-1:0] onehot);
    port_index = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (onehot[i]) begin
        port_index = port_index | PORT_W'(i);
      end
    end
  endfunction

  // stage 1: inputs with the weights applied
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_term_r <= '0;
      miss_term_r  <= '0;
      hint_term_r  <= '0;
      usable_r     <= '0;
      down_r       <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        depth_term_r[p] <= TERM_W'(i_egr_depth[p]) << i_cfg.weight_queue;
        miss_term_r[p]  <= TERM_W'(i_egr_missing[p]) << i_cfg.weight_credit;
        hint_term_r[p]  <= TERM_W'(i_egr_hint[p]) << i_cfg.weight_hint;
      end
      down_r   <= ~(i_link_up & i_cfg.port_enable[NUM_PORTS-1:0]);
      usable_r <= i_link_up & i_cfg.port_enable[NUM_PORTS-1:0] & i_egr_cr_ready;
    end
  end

  // stage 2: cost sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        cost_r[p] <= COST_W'(depth_term_r[p]) + COST_W'(miss_term_r[p]) + COST_W'(hint_term_r[p]);
      end
    end
  end

  // stage 3: pairwise compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      less_r  <= '0;
      equal_r <= '1;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          less_r[i][j]  <= cost_r[i] < cost_r[j];
          equal_r[i][j] <= cost_r[i] == cost_r[j];
        end
      end
    end
  end

  // selection against the live room of each egress
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      req_ok[p] = usable_r[p] &&
          (i_req_vc < VC_W'(NUM_DATA_VCS)) &&
          (i_egr_room[p][i_req_vc[DVC_W-1:0]] >= 8'(i_req_flits));
      ack_ok[p] = usable_r[p] && i_egr_ack_room[p];
    end
  end

  assign req_win = pick(req_ok, less_r, equal_r, sel_ptr_r);
  assign ack_win = pick(ack_ok, less_r, equal_r, ack_ptr_r);
  assign ack_next = pick_next(ack_ok, less_r, equal_r, ack_ptr_r);
  assign req_port = port_index(req_win);
  assign ack_port = port_index(ack_win);
  assign ack_next_port = port_index(ack_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_port_r  <= '0;
      sel_ptr_r   <= '0;
      ack_valid_r <= '0;
      ack_port_r  <= '0;
      ack_ptr_r   <= '0;
    end else begin
      sel_valid_r <= i_req_valid && (req_win != '0);
      sel_port_r  <= req_port;
      if (i_req_valid && (req_win != '0)) begin
        sel_ptr_r <= (32'(req_port) == NUM_PORTS - 1) ? '0 : req_port + 1'b1;
      end
      ack_valid_r <= {ack_next != '0, ack_win != '0};
      ack_port_r  <= {ack_next_port, ack_port};
      if (ack_win != '0) begin
        ack_ptr_r <= (32'(ack_port) == NUM_PORTS - 1) ? '0 : ack_port + 1'b1;
      end
    end
  end

  assign o_sel_valid = sel_valid_r;
  assign o_sel_port = sel_port_r;
  assign o_ack_port_valid = ack_valid_r;
  assign o_ack_port = ack_port_r;
  assign o_port_down = down_r;

  // assertions
  initial begin
    assert (NUM_PORTS >= 2 && NUM_PORTS <= (1 << PORT_W))
    else $fatal(1, "brg_adapt: unsupported port count");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_win) && $onehot0(ack_win))
  else $error("brg_adapt: more than one port chosen");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_win & ~req_ok) == '0 && (ack_win & ~ack_ok) == '0)
  else $error("brg_adapt: masked port chosen");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_ok != '0) == (req_win != '0) && (ack_ok != '0) == (ack_win != '0))
  else $error("brg_adapt: no port chosen while one qualifies");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      ack_next
  ) && (ack_next & ~ack_ok) == '0 && (ack_next & ack_win) == '0)
  else $error("brg_adapt: second ack port not a single allowed port apart from the first");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_next != '0) == ($countones(
      ack_ok
  ) >= 2))
  else $error("brg_adapt: no second ack port while two ports qualify");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ack_port_valid[1] |-> o_ack_port_valid[0] && o_ack_port[1] != o_ack_port[0])
  else $error("brg_adapt: second ack port without a first or equal to it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |-> (($past(
      o_port_down
  ) >> o_sel_port) & NUM_PORTS'(1)) == '0)
  else $error("brg_adapt: down port chosen");

endmodule
