// Coincidence testbench helpers

package thy_coin_tb_pkg;

  typedef string words_t[$];

  // Split a line into words, dropping any comment
  function automatic words_t split_words(input string line);
    words_t words;
    int start;
    int stop;

    stop = line.len();
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == "#") begin
        stop = i;
        break;
      end
    end

    start = -1;
    for (int i = 0; i <= stop; i++) begin
      byte ch;
      bit  blank;

      ch = (i < stop) ? line.getc(i) : 8'h20;
      blank = (ch == 8'h20) || (ch == 8'h09) || (ch == 8'h0A) || (ch == 8'h0D);
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end
    end
    return words;
  endfunction

  // Parse an unsigned decimal number
  function automatic bit parse_dec(input string word, output longint value);
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte ch;

      ch = word.getc(i);
      if (ch < "0" || ch > "9") return 0;
      value = value * 10 + longint'(ch) - longint'("0");
    end
    return 1;
  endfunction

  // Parse a hex number of at most digits characters
  function automatic bit parse_hex(input string word, input int digits, output logic [255:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > digits) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte ch;
      logic [3:0] nibble;

      ch = word.getc(i);
      if (ch >= "0" && ch <= "9") nibble = ch[3:0];
      else if (ch >= "a" && ch <= "f") nibble = ch[3:0] + 4'd9;
      else if (ch >= "A" && ch <= "F") nibble = ch[3:0] + 4'd9;
      else return 0;
      value = {value[251:0], nibble};
    end
    return 1;
  endfunction

endpackage
