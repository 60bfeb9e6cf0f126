// APB master

module thy_coin_tb_apb
  import thy_coin_pkg::*;
  import thy_coin_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  cycle,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic   [APB_ADDR_W-1:0] paddr,
    output logic   [          31:0] pwdata,
    output logic   [           3:0] pstrb,
    output logic   [           2:0] pprot,
    input  logic   [          31:0] prdata,
    input  logic                    pready
);

  typedef enum {
    ACCESS_WRITE,
    ACCESS_READ,
    ACCESS_POLL
  } access_kind_e;

  typedef enum {
    RESET_RESTART,
    RESET_EARLY,
    RESET_HOLD
  } reset_mode_e;

  typedef struct {
    longint                start;
    access_kind_e          kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
    logic [31:0]           mask;
    logic [31:0]           value;
    longint                limit;
    logic [2:0]            prot;
    reset_mode_e           mode;
    string                 where;
  } access_t;

  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  access_t accesses[$];
  phase_e phase;
  longint next_start;
  longint poll_start;
  string error;
  longint options;
  longint restarts;
  longint waits;

  // Read apb.txt
  function automatic string load(input string path);
    int fd;
    int line_number;
    string line;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    accesses = {};
    phase = PHASE_IDLE;
    next_start = 0;
    poll_start = -1;
    error = "";
    options = 0;
    restarts = 0;
    waits = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      access_t access;
      logic [255:0] addr;
      logic [255:0] data;
      logic [255:0] strb;
      logic [255:0] mask;
      logic [255:0] value;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      access.where = $sformatf("%s:%0d", path, line_number);
      access.data = '0;
      access.strb = '0;
      access.mask = '0;
      access.value = '0;
      access.limit = 0;
      access.prot = '0;
      access.mode = RESET_RESTART;
      good = words.size() >= 3 && parse_dec(words[0], access.start) && parse_hex(words[2], 3, addr);
      if (good) begin
        access.addr = addr[APB_ADDR_W-1:0];
        case (words[1])
          "W": begin
            access.kind = ACCESS_WRITE;
            good = words.size() == 5 && parse_hex(words[3], 8, data) &&
                parse_hex(words[4], 1, strb);
            access.data = data[31:0];
            access.strb = strb[3:0];
          end
          "R": begin
            access.kind = ACCESS_READ;
            good = words.size() == 3;
          end
          "P": begin
            access.kind = ACCESS_POLL;
            good = words.size() == 6 && parse_hex(words[3], 8, mask) &&
                parse_hex(words[4], 8, value) && parse_dec(words[5], access.limit);
            access.mask = mask[31:0];
            access.value = value[31:0];
          end
          default: good = 1'b0;
        endcase
      end
      if (!good) begin
        $fclose(fd);
        return {access.where, ": bad APB line"};
      end
      accesses.push_back(access);
    end
    $fclose(fd);
    return "";
  endfunction

  // Read apb_drive.txt if it exists
  // A line names an access by its place among the access lines of apb.txt,
  // from 1, and gives its pprot and reset mode. A restart access (the default)
  // starts again with a setup phase after reset, an early one may also start
  // in reset, and a hold access keeps every signal through reset until pready.
  function automatic string load_options(input string path);
    int fd;
    int line_number;
    string line;
    bit given[longint];

    fd = $fopen(path, "r");
    if (fd == 0) return "";

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint number;
      logic [255:0] prot;
      string where;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      where = $sformatf("%s:%0d", path, line_number);
      good = words.size() == 3 && parse_dec(words[0], number) && parse_hex(words[1], 1, prot);
      good = good && number >= 1 && number <= longint'(accesses.size()) && !given.exists(number) &&
          prot[255:3] == '0;
      if (good) begin
        given[number] = 1'b1;
        accesses[number-1].prot = prot[2:0];
        case (words[2])
          "restart": accesses[number-1].mode = RESET_RESTART;
          "early": accesses[number-1].mode = RESET_EARLY;
          "hold": accesses[number-1].mode = RESET_HOLD;
          default: good = 1'b0;
        endcase
      end
      if (!good) begin
        $fclose(fd);
        return {where, ": bad APB option line"};
      end
      options++;
    end
    $fclose(fd);
    return "";
  endfunction

  // Close an access whose access phase met pready
  // A poll whose read misses its value reads again from the next edge, and
  // fails once MAXCYCLES edges have passed since its first setup phase.
  always @(posedge clk) begin
    if (phase == PHASE_ACCESS && psel && penable && !pready) waits++;
    if (phase == PHASE_ACCESS && psel && penable && pready) begin
      phase = PHASE_IDLE;
      next_start = cycle + 1;
      if (accesses[0].kind != ACCESS_POLL || (prdata & accesses[0].mask) == accesses[0].value) begin
        void'(accesses.pop_front());
        poll_start = -1;
      end
    end
    if (poll_start >= 0 && cycle - poll_start >= accesses[0].limit && error == "")
      error = $sformatf(
          "%s: poll of %03h for %08h under mask %08h not met in %0d cycles",
          accesses[0].where,
          accesses[0].addr,
          accesses[0].value,
          accesses[0].mask,
          accesses[0].limit
      );
  end

  // Drive the coming edge
  // Reset ends an access in restart or early mode, which starts again with its
  // setup phase. Only early and hold accesses start while the edge is in reset.
  always @(negedge clk) begin
    if (!rst_n && phase != PHASE_IDLE && accesses[0].mode != RESET_HOLD) begin
      phase = PHASE_IDLE;
      restarts++;
    end

    case (phase)
      PHASE_IDLE: begin
        if (accesses.size() != 0 && accesses[0].start <= cycle && next_start <= cycle &&
            (rst_n || accesses[0].mode != RESET_RESTART)) begin
          phase = PHASE_SETUP;
          if (accesses[0].kind == ACCESS_POLL && poll_start < 0) poll_start = cycle;
          psel    = 1'b1;
          penable = 1'b0;
          pwrite  = accesses[0].kind == ACCESS_WRITE;
          paddr   = accesses[0].addr;
          pwdata  = accesses[0].data;
          pstrb   = accesses[0].strb;
          pprot   = accesses[0].prot;
        end else begin
          psel    = 1'b0;
          penable = 1'b0;
        end
      end
      PHASE_SETUP: begin
        phase   = PHASE_ACCESS;
        penable = 1'b1;
      end
      default: ;
    endcase
  end

endmodule
