module brg_eject_sva
  import brg_pkg::*;
  import brg_rx_pkg::*;
#(
    parameter int NUM_PORTS = brg_pkg::NUM_PORTS,
    parameter int REQ_WAIT  = 4
) (
    input logic                                                          i_clk,
    input logic                                                          i_rst_n,
    input logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_valid,
    input logic     [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_done,
    input rx_meta_t [  NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] i_q_meta,
    input logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  o_rd_req,
    input logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0][      DVC_W-1:0] o_rd_vc,
    input logic     [  NUM_PORTS-1:0][ NUM_STREAMS-1:0]                  i_rd_grant,
    input logic     [NUM_STREAMS-1:0]                                    i_ej_tready,
    input logic                                                          i_mres_valid,
    input mres_t                                                         i_mres
);

  // A waiting response may have every other queue head of its stream ahead of
  // it, each of the longest packet read at half rate when ack reads take every
  // other grant, plus the pipeline. A waiting request may have REQ_WAIT
  // responses and one request per port ahead of it on top of that.
  localparam int BOUND = 2 * NUM_PORTS * NUM_DATA_VCS * (MAX_PKT_FLITS + 1) + 16;
  localparam int REQ_BOUND = BOUND + 2 * NUM_PORTS * (REQ_WAIT + 1) * (MAX_PKT_FLITS + 1);
  localparam int NUM_TICKETS = 1 << TICKET_W;
  localparam int WAIT_W = $clog2(REQ_BOUND + 1);

  logic [NUM_PORTS-1:0][NUM_TICKETS-1:0] result_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] complete;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0] taken;
  logic [NUM_PORTS-1:0][NUM_DATA_VCS-1:0][NUM_STREAMS-1:0][WAIT_W-1:0] wait_r;

  // a message header waits for its match result
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_DATA_VCS; v++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          complete[p][v][s] = i_q_valid[p][v][s] && i_q_meta[p][v][s].head && i_q_done[p][v][s]
              && (DVC_W'(v) != DVC_REQ || !i_q_meta[p][v][s].msg
              || result_r[p][i_q_meta[p][v][s].ticket]);
          taken[p][v][s] = o_rd_req[p][s] && i_rd_grant[p][s] && 32'(o_rd_vc[p][s]) == v;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
      wait_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_DATA_VCS; v++) begin
          for (int s = 0; s < NUM_STREAMS; s++) begin
            if (!complete[p][v][s] || taken[p][v][s]) begin
              wait_r[p][v][s] <= '0;
            end else if (i_ej_tready[s] && 32'(wait_r[p][v][s]) < REQ_BOUND) begin
              wait_r[p][v][s] <= wait_r[p][v][s] + 1'b1;
            end
            if (taken[p][v][s] && DVC_W'(v) == DVC_REQ && i_q_meta[p][v][s].head
                && i_q_meta[p][v][s].msg) begin
              result_r[p][i_q_meta[p][v][s].ticket] <= 1'b0;
            end
          end
        end
        if (i_mres_valid && 32'(i_mres.port) == p) begin
          result_r[p][i_mres.ticket] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_DATA_VCS; v++) begin : g_vc
      localparam int VC_BOUND = (DVC_W'(v) == DVC_REQ) ? REQ_BOUND : BOUND;

      for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
        // a complete packet at a queue head is taken within the bound while
        // its stream is ready
        a_progress :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            complete[p][v][s] |-> 32'(wait_r[p][v][s]) < VC_BOUND)
        else
          $error(
              "brg_eject_sva: packet at port %0d VC %0d stream %0d waited %0d ready cycles",
              p,
              v,
              s,
              wait_r[p][v][s]
          );

        // the head of a queue is read only while it holds a flit
        a_read_queued :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            taken[p][v][s] |-> i_q_valid[p][v][s])
        else $error("brg_eject_sva: read of an empty queue at port %0d stream %0d", p, s);
      end
    end
  end

endmodule

bind brg_eject brg_eject_sva #(
    .NUM_PORTS(NUM_PORTS),
    .REQ_WAIT (REQ_WAIT)
) u_eject_sva (.*);
