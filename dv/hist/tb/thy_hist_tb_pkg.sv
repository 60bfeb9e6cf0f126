// Histogrammer testbench helpers

package thy_hist_tb_pkg;

  typedef string words_t[$];
  typedef longint unsigned random_t;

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
      blank = (ch == 8'h20) || (ch == 8'h09) || (ch == 8'h0A) || (ch == 8'h0D) || (ch == "=");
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

  // Parse a hex number of at most digits characters, with an optional 0x
  function automatic bit parse_hex(input string word, input int digits, output logic [255:0] value);
    string text;

    value = '0;
    text  = word;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X"))
      text = text.substr(2, text.len() - 1);
    if (text.len() == 0 || text.len() > digits) return 0;
    for (int i = 0; i < text.len(); i++) begin
      byte ch;
      logic [3:0] nibble;

      ch = text.getc(i);
      if (ch >= "0" && ch <= "9") nibble = ch[3:0];
      else if (ch >= "a" && ch <= "f") nibble = ch[3:0] + 4'd9;
      else if (ch >= "A" && ch <= "F") nibble = ch[3:0] + 4'd9;
      else return 0;
      value = {value[251:0], nibble};
    end
    return 1;
  endfunction

  // Parse a probability from 0 to 1
  function automatic bit parse_probability(input string word, output real value);
    value = 0.0;
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte ch;

      ch = word.getc(i);
      if ((ch < "0" || ch > "9") && ch != ".") return 0;
    end
    value = word.atoreal();
    return value >= 0.0 && value <= 1.0;
  endfunction

  // Mix a splitmix64 state into a draw
  localparam random_t RANDOM_STEP = 64'h9E37_79B9_7F4A_7C15;

  function automatic random_t random_mix(input random_t state);
    random_t mixed;

    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Turn a draw into a whole number in [low, high]
  function automatic longint random_range(input random_t value, input longint low,
                                          input longint high);
    if (high <= low) return low;
    return low + longint'(value % random_t'(high - low + 1));
  endfunction

  // Turn a draw into true with the given probability
  function automatic bit random_chance(input random_t value, input real probability);
    if (probability >= 1.0) return 1'b1;
    if (probability <= 0.0) return 1'b0;
    return real'(value >> 11) < probability * 9007199254740992.0;
  endfunction

endpackage
