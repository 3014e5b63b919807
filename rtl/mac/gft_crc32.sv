// CRC-32 over one port word

module gft_crc32 (
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    input  logic [ 3:0] keep,
    output logic [31:0] crc_out
);

  // Reflected IEEE 802.3 polynomial
  localparam logic [31:0] Poly = 32'hedb8_8320;

  // Fold in the first n bytes, lane 0 first, least significant bit first
  function automatic logic [31:0] fold(logic [31:0] crc_start, logic [31:0] bytes, int unsigned n);
    logic [31:0] crc;
    crc = crc_start;
    for (int unsigned bit_index = 0; bit_index < 8 * n; bit_index++) begin
      crc = (crc >> 1) ^ (Poly & {32{crc[0] ^ bytes[bit_index]}});
    end
    return crc;
  endfunction

  // Fold one, two, three and four bytes side by side and pick by the
  // length. Keep is contiguous from lane 0, as on every word stream, and
  // the four folds are flat XOR trees where a lane-by-lane select would
  // chain four byte steps.
  always_comb begin
    if (keep[3]) crc_out = fold(crc_in, data, 4);
    else if (keep[2]) crc_out = fold(crc_in, data, 3);
    else if (keep[1]) crc_out = fold(crc_in, data, 2);
    else if (keep[0]) crc_out = fold(crc_in, data, 1);
    else crc_out = crc_in;
  end

endmodule
