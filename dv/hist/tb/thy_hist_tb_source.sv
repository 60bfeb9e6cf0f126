// Record source

module thy_hist_tb_source
  import thy_hist_pkg::*;
  import thy_hist_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  longint              cycle,
    output logic                tvalid,
    input  logic                tready,
    output logic   [AXIS_W-1:0] tdata,
    output logic                tlast
);

  longint starts[$];
  longint gaps[$];
  logic [AXIS_W-1:0] records[$];
  longint loaded;
  longint last_taken;
  bit taken;
  logic rst_n_past;
  int errors;
  string first_error;

  // Read records.txt
  function automatic string load(input string path);
    int fd;
    int line_number;
    string line;

    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b1;
    loaded = 0;
    last_taken = -1;
    taken = 1'b0;
    rst_n_past = 1'b0;
    errors = 0;
    first_error = "";
    starts = {};
    gaps = {};
    records = {};

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint start;
      longint gap;
      logic [255:0] data;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 3 || !parse_dec(
              words[0], start
          ) || !parse_dec(
              words[1], gap
          ) || words[2].len() != AXIS_W / 4 || !parse_hex(
              words[2], AXIS_W / 4, data
          )) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad record line", path, line_number);
      end
      starts.push_back(start);
      gaps.push_back(gap);
      records.push_back(data);
      loaded++;
    end
    $fclose(fd);
    return "";
  endfunction

  // Count the records due by an edge that were never taken
  function automatic longint waiting(input longint last);
    longint count;

    count = 0;
    foreach (starts[i]) if (starts[i] <= last) count++;
    return count;
  endfunction

  // Note the take of each edge
  always @(posedge clk) begin
    if ((!rst_n || !rst_n_past) && tready) begin
      errors++;
      if (errors == 1) begin
        first_error = "s_axis_tready high in reset or the first cycle after it";
        $display("[%0d] source: %s", cycle, first_error);
      end
    end
    taken = tvalid && tready;
    if (taken) last_taken = cycle;
    rst_n_past <= rst_n;
  end

  // Offer the next record once its cycle and gap have passed
  // The first record waits for its cycle only, and a record cut by reset is
  // offered again from the first edge out of it.
  always @(negedge clk) begin
    if (taken) begin
      void'(starts.pop_front());
      void'(gaps.pop_front());
      void'(records.pop_front());
      tvalid = 1'b0;
    end
    taken = 1'b0;

    if (!rst_n) begin
      tvalid = 1'b0;
    end else if (!tvalid && starts.size() != 0 && starts[0] <= cycle &&
                 (last_taken < 0 || last_taken + 1 + gaps[0] <= cycle)) begin
      tvalid = 1'b1;
      tdata  = records[0];
    end
  end

endmodule
