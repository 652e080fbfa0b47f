// FCS byte update

module cty_crc16
  import cty_pkg::*;
(
    input  logic [FCS_BYTES*BYTE_W-1:0] crc_in,
    input  logic [          BYTE_W-1:0] data,
    output logic [FCS_BYTES*BYTE_W-1:0] crc_out
);

  localparam int unsigned CRC_W = FCS_BYTES * BYTE_W;

  // x^16 + x^12 + x^5 + 1, bit-reversed because the FCS is sent LSB first
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 16'h8408;

  // Shift the byte in, LSB first
  always_comb begin
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = crc_in;
    for (int unsigned bit_index = 0; bit_index < BYTE_W; bit_index++) begin
      feedback = crc[0] ^ data[bit_index];
      crc = crc >> 1;
      if (feedback) crc = crc ^ POLY_REFLECTED;
    end
    crc_out = crc;
  end

endmodule
