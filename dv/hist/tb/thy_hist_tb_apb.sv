// APB master and frame pulses

module thy_hist_tb_apb
  import thy_hist_pkg::*;
  import thy_hist_tb_pkg::*;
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
    input  logic                    pready,
    output logic                    frame
);

  typedef enum {
    ACCESS_WRITE,
    ACCESS_READ,
    ACCESS_POLL
  } access_kind_e;

  typedef struct {
    longint                start;
    access_kind_e          kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
    logic [2:0]            prot;
    logic [31:0]           mask;
    logic [31:0]           value;
    longint                limit;
    string                 where;
  } access_t;

  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  access_t accesses[$];
  longint loaded;
  phase_e phase;
  longint next_start;
  longint poll_start;
  bit frames[longint];
  logic rst_n_past;
  string error;

  // Keep the first failure and show it
  function automatic void fail(input string message);
    if (error != "") return;
    error = message;
    $display("[%0d] apb: %s", cycle, message);
  endfunction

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
    frame = 1'b0;
    phase = PHASE_IDLE;
    next_start = 0;
    poll_start = -1;
    loaded = 0;
    rst_n_past = 1'b0;
    error = "";
    accesses = {};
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
      logic [255:0] prot;
      logic [255:0] mask;
      logic [255:0] value;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      access.where = $sformatf("%s:%0d", path, line_number);
      access.data = '0;
      access.strb = 4'hF;
      access.prot = '0;
      access.mask = '0;
      access.value = '0;
      access.limit = 0;
      good = words.size() >= 3 && parse_dec(words[0], access.start) && parse_hex(words[2], 3, addr);
      if (good) begin
        access.addr = addr[APB_ADDR_W-1:0];
        case (words[1])
          "W": begin
            access.kind = ACCESS_WRITE;
            good = words.size() == 6 && parse_hex(words[3], 8, data) &&
                parse_hex(words[4], 1, strb) && parse_hex(words[5], 1, prot) && prot[3] == 1'b0;
            access.data = data[31:0];
            access.strb = strb[3:0];
            access.prot = prot[2:0];
          end
          "R": begin
            access.kind = ACCESS_READ;
            good = words.size() == 4 && parse_hex(words[3], 1, prot) && prot[3] == 1'b0;
            access.prot = prot[2:0];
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
    loaded = longint'(accesses.size());
    return "";
  endfunction

  // Read frame.txt
  function automatic string load_frames(input string path);
    int fd;
    int line_number;
    string line;

    frames.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint edge_number;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 1 || !parse_dec(words[0], edge_number)) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad frame line", path, line_number);
      end
      frames[edge_number] = 1'b1;
    end
    $fclose(fd);
    return "";
  endfunction

  // Close an access whose access phase met pready
  // A poll that misses its value reads again from the next edge and fails
  // once MAXCYCLES edges have passed since its first setup phase.
  always @(posedge clk) begin
    if ((!rst_n || !rst_n_past) && pready) fail("pready high in reset or the first cycle after it");
    if (rst_n && rst_n_past && phase == PHASE_ACCESS && !pready)
      fail($sformatf("%s: pready low in an access phase", accesses[0].where));

    if (phase == PHASE_ACCESS && pready) begin
      phase = PHASE_IDLE;
      next_start = cycle + 1;
      if (accesses[0].kind != ACCESS_POLL || (prdata & accesses[0].mask) == accesses[0].value) begin
        void'(accesses.pop_front());
        poll_start = -1;
      end
    end
    if (poll_start >= 0 && cycle - poll_start >= accesses[0].limit)
      fail($sformatf(
           "%s: poll of %03h for %08h under mask %08h not met in %0d cycles",
           accesses[0].where,
           accesses[0].addr,
           accesses[0].value,
           accesses[0].mask,
           accesses[0].limit
           ));
    rst_n_past <= rst_n;
  end

  // Drive the coming edge
  // An access holds its signals through a reset until pready.
  always @(negedge clk) begin
    frame = frames.exists(cycle);

    case (phase)
      PHASE_IDLE: begin
        if (accesses.size() != 0 && accesses[0].start <= cycle && next_start <= cycle) begin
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
