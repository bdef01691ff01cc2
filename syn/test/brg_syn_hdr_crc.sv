module brg_syn_hdr_crc
  import brg_pkg::*;
(
    input  logic                    i_clk,
    input  logic [HDR_FIELDS_W-1:0] i_fields,
    output logic [       CRC_W-1:0] o_crc
);

  logic [HDR_FIELDS_W-1:0] fields_r;
  logic [       CRC_W-1:0] crc_r;

  always_ff @(posedge i_clk) begin
    fields_r <= i_fields;
    crc_r    <= hdr_crc(fields_r);
  end

  assign o_crc = crc_r;

endmodule
