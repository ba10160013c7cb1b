// Uplink CRC-32 step

module gr_uplink_crc
  import gr_pkg::*;
(
    input  word_t i_crc,
    input  word_t i_word,
    output word_t o_crc
);

  // Reflected polynomial of zlib's CRC-32
  localparam word_t POLY = 32'hEDB8_8320;

  // Fold in the four bytes, most significant first, each from its bit 0 up
  always_comb begin
    word_t crc;
    crc = i_crc;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      crc = crc ^ word_t'(i_word[8*byte_index+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ POLY) : (crc >> 1);
      end
    end
    o_crc = crc;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  always_comb begin
    if (!$isunknown({i_crc, i_word})) begin
      a_crc_known :
      assert final (!$isunknown(o_crc))
      else $error("gr_uplink_crc: unknown CRC from known inputs");
    end
  end
`endif

endmodule
