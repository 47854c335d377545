// Vector-file parsing for the testbenches
package hb_tb_pkg;

  // split a record into whitespace-separated tokens
  function automatic void split_tokens(input string line, ref string tokens[$]);
    int start;
    bit in_word;
    tokens.delete();
    in_word = 0;
    start   = 0;
    for (int i = 0; i <= line.len(); i++) begin
      byte character;
      bit  blank;
      character = (i < line.len()) ? line.getc(i) : 8'h20;
      blank = (character == 8'h20) || (character == 8'h09) || (character == 8'h0A) ||
              (character == 8'h0D);
      if (!blank && !in_word) begin
        start   = i;
        in_word = 1;
      end else if (blank && in_word) begin
        tokens.push_back(line.substr(start, i - 1));
        in_word = 0;
      end
    end
  endfunction

  // hex without prefix, up to 768 bits (a wide-port row)
  function automatic bit parse_hex_wide(input string text, output logic [767:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 192) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte character;
      logic [3:0] digit;
      character = text.getc(i);
      if (character >= "0" && character <= "9") digit = 4'(int'(character) - "0");
      else if (character >= "a" && character <= "f") digit = 4'(int'(character) - "a" + 10);
      else if (character >= "A" && character <= "F") digit = 4'(int'(character) - "A" + 10);
      else return 0;
      value = {value[763:0], digit};
    end
    return 1;
  endfunction

  // hex without prefix, up to 64 bits
  function automatic bit parse_hex(input string text, output logic [63:0] value);
    logic [767:0] wide;
    bit good;
    value = '0;
    if (text.len() > 16) return 0;
    good  = parse_hex_wide(text, wide);
    value = wide[63:0];
    return good;
  endfunction

  // unsigned decimal
  function automatic bit parse_dec(input string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte character;
      character = text.getc(i);
      if (character < "0" || character > "9") return 0;
      value = value * 10 + longint'(character) - 64'd48;
    end
    return 1;
  endfunction

  // blank lines and lines starting with # carry no record
  function automatic bit is_blank_or_comment(input string line);
    for (int i = 0; i < line.len(); i++) begin
      byte character;
      character = line.getc(i);
      if (character == "#") return 1;
      if (character != 8'h20 && character != 8'h09 && character != 8'h0A && character != 8'h0D)
        return 0;
    end
    return 1;
  endfunction

endpackage
