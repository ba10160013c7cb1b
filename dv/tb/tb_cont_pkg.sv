// Top-level testbench helpers

package tb_cont_pkg;

  localparam int CHANNELS = 64;
  localparam int COLUMNS = 32;
  localparam int CODE_BITS = 12;
  localparam realtime BUNCH_PERIOD = 25.0ns;
  localparam logic [31:0] IDLE_WORD = 32'hBCBC_BCBC;
  localparam logic [31:0] FILL_WORD = 32'hF1F1_F1F1;

  // Fraction of a core period from a core clock edge to each edge of a 'tot' pulse
  localparam real TOT_PHASE = 0.5;

  // Decoded fast command data
  localparam int CMD_IDLE = 0;
  localparam int CMD_BC0 = 1;
  localparam int CMD_ACCEPT = 2;
  localparam int CMD_ACCEPT_BC0 = 3;
  localparam int CMD_RESYNC = 5;
  localparam int CMD_ECR = 6;

  // Header 1 flag bits
  localparam int FLAG_DATA_LOST = 9;
  localparam int FLAG_OVERFLOW = 10;
  localparam int FLAG_SOFT_RESET = 15;
  localparam int FLAG_BCID_UNKNOWN = 18;

  // Charge and time stored in one channel, each with its comparator delay
  typedef struct {
    real charge;
    real charge_delay;
    real time_value;
    real time_delay;
  } cell_t;

  // Advance a zlib CRC-32 over one word, most significant byte first
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [31:0] word);
    logic [31:0] next = crc;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      next ^= 32'(word[8*byte_index+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
      end
    end
    return next;
  endfunction

  // Decode a fast command, with status 0 clean, 1 corrected and 2 dropped
  function automatic void fcmd_decode(input logic [7:0] code, output int data, output int status);
    logic [7:0] bits = code;
    logic [2:0] syndrome;
    syndrome[0] = bits[0] ^ bits[2] ^ bits[4] ^ bits[6];
    syndrome[1] = bits[1] ^ bits[2] ^ bits[5] ^ bits[6];
    syndrome[2] = bits[3] ^ bits[4] ^ bits[5] ^ bits[6];
    status = 0;
    if (^bits) begin
      status = 1;
      if (syndrome == 0) bits[7] = ~bits[7];
      else bits[syndrome-1] = ~bits[syndrome-1];
    end else if (syndrome != 0) begin
      status = 2;
      data = CMD_IDLE;
      return;
    end
    data = {28'd0, bits[6], bits[5], bits[4], bits[2]};
  endfunction

  // Value of one hexadecimal digit, or -1
  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // Bytes of a hexadecimal string whose byte i sits in bits 8i+7:8i
  function automatic void hex_bytes(input string text, input int count, output byte unsigned bytes[]);
    bytes = new[count];
    foreach (bytes[index]) bytes[index] = 0;
    for (int position = 0; position < text.len(); position++) begin
      int nibble = (text.len() - 1 - position);
      int digit = hex_digit(text[position]);
      if (digit < 0 || nibble / 2 >= count) continue;
      bytes[nibble/2] |= byte'(digit << (4 * (nibble % 2)));
    end
  endfunction

  // Hexadecimal text of a byte array, highest byte first
  function automatic string bytes_hex(byte unsigned bytes[]);
    string text = "";
    for (int index = bytes.size() - 1; index >= 0; index--) text = {text, $sformatf("%02x", bytes[index])};
    return text;
  endfunction

  // Trim a line read with $fgets
  function automatic string chomp(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

endpackage
