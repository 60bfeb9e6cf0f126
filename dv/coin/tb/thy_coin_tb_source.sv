// Stream sources

module thy_coin_tb_source
  import thy_coin_pkg::*;
  import thy_coin_tb_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  longint                           cycle,
    output logic   [          N_STREAMS-1:0] tvalid,
    input  logic   [          N_STREAMS-1:0] tready,
    output logic   [AXIS_IN_W*N_STREAMS-1:0] tdata
);

  longint starts[N_STREAMS][$];
  logic [AXIS_IN_W-1:0] singles[N_STREAMS][$];
  logic [N_STREAMS-1:0] taken;
  longint loaded;

  // Read streams.txt into one queue per stream
  function automatic string load(input string path);
    int fd;
    int line_number;
    string line;

    tvalid = '0;
    tdata  = '0;
    taken  = '0;
    loaded = 0;
    for (int s = 0; s < N_STREAMS; s++) begin
      starts[s]  = {};
      singles[s] = {};
    end

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint start;
      longint stream;
      logic [255:0] data;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 3 || !parse_dec(
              words[0], start
          ) || !parse_dec(
              words[1], stream
          ) || words[2].len() != AXIS_IN_W / 4 || !parse_hex(
              words[2], AXIS_IN_W / 4, data
          )) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad single line", path, line_number);
      end
      if (stream >= longint'(N_STREAMS)) begin
        $fclose(fd);
        return $sformatf(
            "%s:%0d: stream %0d outside the build's %0d streams",
            path,
            line_number,
            stream,
            N_STREAMS
        );
      end
      starts[int'(stream)].push_back(start);
      singles[int'(stream)].push_back(data[AXIS_IN_W-1:0]);
      loaded++;
    end
    $fclose(fd);
    return "";
  endfunction

  // Count the singles not taken by the end
  function automatic longint waiting(input longint last);
    longint count;

    count = 0;
    for (int s = 0; s < N_STREAMS; s++) begin
      foreach (starts[s][i]) if (starts[s][i] <= last) count++;
    end
    return count;
  endfunction

  // Note the takes of each edge
  always @(posedge clk) taken = tvalid & tready;

  // Offer each stream's next single from its cycle on
  // A source stays quiet while rst_n is low and offers the same single
  // again after reset.
  always @(negedge clk) begin
    for (int s = 0; s < N_STREAMS; s++) begin
      if (taken[s]) begin
        void'(starts[s].pop_front());
        void'(singles[s].pop_front());
        tvalid[s] = 1'b0;
      end
      if (!rst_n) begin
        tvalid[s] = 1'b0;
      end else if (!tvalid[s] && starts[s].size() != 0 && starts[s][0] <= cycle) begin
        tvalid[s] = 1'b1;
        tdata[s*AXIS_IN_W+:AXIS_IN_W] = singles[s][0];
      end
    end
    taken = '0;
  end

endmodule
