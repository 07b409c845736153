// CRC-32 helpers

package anf_crc_pkg;

  // Reflected zlib polynomial, initial value and final inversion
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Advance over 256 bits, bit 0 first
  function automatic logic [31:0] crc32_step256(logic [31:0] crc, logic [255:0] data);
    logic [31:0] state;
    state = crc;
    for (int bit_index = 0; bit_index < 256; bit_index++) begin
      state = (state >> 1) ^ ({32{state[0] ^ data[bit_index]}} & CRC_POLY);
    end
    return state;
  endfunction

  // Advance over 96 bits, bit 0 first
  function automatic logic [31:0] crc32_step96(logic [31:0] crc, logic [95:0] data);
    logic [31:0] state;
    state = crc;
    for (int bit_index = 0; bit_index < 96; bit_index++) begin
      state = (state >> 1) ^ ({32{state[0] ^ data[bit_index]}} & CRC_POLY);
    end
    return state;
  endfunction

endpackage
