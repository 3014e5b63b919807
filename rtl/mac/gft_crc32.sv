// CRC-32 over one port word

module gft_crc32 (
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    input  logic [ 3:0] keep,
    output logic [31:0] crc_out
);

  // Reflected IEEE 802.3 polynomial
  localparam logic [31:0] Poly = 32'hedb8_8320;

  // Fold in the kept bytes, lane 0 first, least significant bit first
  always_comb begin
    logic [31:0] crc;
    crc = crc_in;
    for (int lane = 0; lane < 4; lane++) begin
      if (keep[lane]) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (crc[0] ^ data[8*lane+bit_index]) begin
            crc = (crc >> 1) ^ Poly;
          end else begin
            crc = crc >> 1;
          end
        end
      end
    end
    crc_out = crc;
  end

endmodule
