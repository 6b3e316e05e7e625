// ============================================================================
// lbp_tb_pkg.sv : top-level testbench verdict and text parsing
// ============================================================================

package lbp_tb_pkg;

  typedef string word_list_t[$];

  // Result beat as {TLAST, TDATA}
  typedef logic [64:0] record_beat_t;
  typedef record_beat_t record_t[$];

  // Window end of an expected record that has no latency, and of one whose
  // window end the case does not give
  localparam longint WINDOW_END_NONE = -1;
  localparam longint WINDOW_END_UNKNOWN = -2;

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  bit    test_failed = 1'b0;
  string activity = "power-on reset";

  // Only the first failure is reported, because later ones are usually its
  // consequences.
  function automatic void fail(input string reason);
    if (!test_failed) begin
      test_failed = 1'b1;
      $display("TEST FAILED: %s", reason);
    end
    $finish;
  endfunction

  // --------------------------------------------------------------------------
  // Text parsing
  // --------------------------------------------------------------------------
  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  // Line without its trailing white space
  function automatic string trim_end(input string line);
    int length = line.len();
    while (length > 0 && is_space(line[length-1])) length--;
    return (length == 0) ? "" : line.substr(0, length - 1);
  endfunction

  // Words of one line, up to a # comment
  function automatic word_list_t split_words(input string line);
    word_list_t words;
    int         start = -1;
    for (int index = 0; index <= line.len(); index++) begin
      byte character = (index < line.len()) ? line[index] : " ";
      if (character == "#") character = " ";
      if (is_space(character)) begin
        if (start >= 0) words.push_back(line.substr(start, index - 1));
        start = -1;
        if (index < line.len() && line[index] == "#") break;
      end else if (start < 0) begin
        start = index;
      end
    end
    return words;
  endfunction

  // Hex number of at most 16 digits, no prefix
  function automatic bit parse_hex(input string text, output logic [63:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int index = 0; index < text.len(); index++) begin
      byte        character = text[index];
      logic [3:0] nibble;
      if (character >= "0" && character <= "9") nibble = 4'(int'(character) - int'("0"));
      else if (character >= "a" && character <= "f") nibble = 4'(int'(character) - int'("a") + 10);
      else if (character >= "A" && character <= "F") nibble = 4'(int'(character) - int'("A") + 10);
      else return 1'b0;
      value = {value[59:0], nibble};
    end
    return 1'b1;
  endfunction

  // Hex number that must fit in the given number of bits
  function automatic bit parse_hex_width(input string text, input int bits,
                                         output logic [63:0] value);
    if (!parse_hex(text, value)) return 1'b0;
    return bits >= 64 || (value >> bits) == 0;
  endfunction

  // Data field of a beat or image file, exactly 16 hex digits
  function automatic bit parse_word(input string text, output logic [63:0] value);
    return text.len() == 16 && parse_hex(text, value);
  endfunction

  // Single digit flag, 0 or 1
  function automatic bit parse_flag(input string text, output logic value);
    value = 1'b0;
    if (text == "0") return 1'b1;
    value = 1'b1;
    return text == "1";
  endfunction

  // Decimal number, no sign
  function automatic bit parse_decimal(input string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 1'b0;
    for (int index = 0; index < text.len(); index++) begin
      byte character = text[index];
      if (character < "0" || character > "9") return 1'b0;
      value = value * 10 + longint'(character) - longint'("0");
    end
    return 1'b1;
  endfunction

endpackage
