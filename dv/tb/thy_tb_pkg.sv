// Testbench file readers and helpers

package thy_tb_pkg;
  import thy_pkg::*;

  typedef string words_t[$];

  // One line of setup.txt or stim.txt
  class thy_tb_command;
    longint cycle;
    string  op;
    words_t args;
    string  where;
  endclass

  typedef thy_tb_command command_list_t[$];

  // Load port bursts
  typedef logic [AXI_DATA_W-1:0] word_list_t[$];
  typedef logic [7:0] strobe_list_t[$];

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } read_beat_t;

  typedef read_beat_t read_list_t[$];

  // Split a line into words
  function automatic words_t split_words(input string line);
    words_t words;
    int start;

    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte ch;
      bit  blank;

      ch = (i < line.len()) ? line.getc(i) : 8'h20;
      blank = (ch == 8'h20) || (ch == 8'h09) || (ch == 8'h0A) || (ch == 8'h0D);
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end
    end
    return words;
  endfunction

  // Parse numbers
  function automatic bit parse_hex(input string word, output logic [127:0] value);
    int count;

    value = '0;
    if (word.len() == 0 || word.len() > 32) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte ch;

      ch = word.getc(i);
      if (!((ch >= "0" && ch <= "9") || (ch >= "a" && ch <= "f") || (ch >= "A" && ch <= "F")))
        return 0;
    end
    count = $sscanf(word, "%h", value);
    return count == 1;
  endfunction

  function automatic bit parse_dec(input string word, output longint value);
    value = 0;
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte ch;

      ch = word.getc(i);
      if (!(ch >= "0" && ch <= "9") && !(i == 0 && ch == "-" && word.len() > 1)) return 0;
    end
    return $sscanf(word, "%d", value) == 1;
  endfunction

  // Read every command line of a file
  function automatic bit read_commands(input string path, input bit timed,
                                       output command_list_t commands, output string error);
    int fd;
    int line_number;
    string line;

    commands = {};
    error = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      thy_tb_command command;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words[0].getc(0) == "#") continue;

      command = new();
      command.where = $sformatf("%s:%0d", path, line_number);
      if (timed) begin
        if (words.size() < 2 || !parse_dec(words[0], command.cycle) || command.cycle < 0) begin
          error = {command.where, ": bad cycle"};
          $fclose(fd);
          return 0;
        end
        void'(words.pop_front());
      end else begin
        command.cycle = 0;
      end
      command.op   = words.pop_front();
      command.args = words;
      commands.push_back(command);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Registers the APB port answers without pslverr
  function automatic bit apb_mapped(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] word;

    word = {addr[APB_ADDR_W-1:2], 2'b00};
    return (word <= REG_ACTIVE) || (word >= REG_CNT_ACCEPTED && word <= REG_SNAP_IN_FLIGHT);
  endfunction

  // Counter registers in address order
  function automatic string counter_name(input int index);
    case (index)
      0: return "CNT_ACCEPTED";
      1: return "CNT_OUTPUT";
      2: return "CNT_DROP_FULL";
      3: return "CNT_DROP_LOAD";
      4: return "CNT_DROP_DISABLED";
      5: return "CNT_ENERGY_REJECT";
      6: return "CNT_ERR_LENGTH";
      7: return "CNT_ERR_TRUNC";
      8: return "CNT_ERR_ORDER";
      9: return "CNT_RECENTERED";
      10: return "SNAP_IN_FLIGHT";
      default: return "";
    endcase
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(input int index);
    return REG_CNT_ACCEPTED + APB_ADDR_W'(4 * index);
  endfunction

  // Step the SINKRAND generator (xorshift32)
  function automatic logic [31:0] xorshift32(input logic [31:0] state);
    logic [31:0] next;

    next = state;
    next = next ^ (next << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

endpackage
