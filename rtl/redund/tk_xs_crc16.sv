// CRC-16-CCITT update by one byte, most significant bit first
module tk_xs_crc16
  import tk_xs_pkg::*;
(
    input  logic [15:0] crc_in,
    input  logic [ 7:0] data,
    output logic [15:0] crc_out
);

  always_comb begin
    logic [15:0] crc;
    crc = crc_in;
    for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[bit_idx]) ? XS_CRC_POLY : 16'h0000);
    end
    crc_out = crc;
  end

endmodule
