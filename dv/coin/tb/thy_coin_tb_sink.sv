// Record sink

module thy_coin_tb_sink
  import thy_coin_tb_pkg::*;
(
    input  logic   clk,
    input  longint cycle,
    output logic   tready
);

  longint starts[$];
  bit levels[$];

  // Read sink.txt, ready is high before its first line
  function automatic string load(input string path);
    int fd;
    int line_number;
    string line;
    longint previous;

    tready = 1'b1;
    starts = {};
    levels = {};

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    previous = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint start;
      longint level;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_dec(
              words[0], start
          ) || !parse_dec(
              words[1], level
          ) || level > 1) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad sink line", path, line_number);
      end
      if (start < previous) begin
        $fclose(fd);
        return $sformatf("%s:%0d: cycle %0d before %0d", path, line_number, start, previous);
      end
      previous = start;
      starts.push_back(start);
      levels.push_back(level[0]);
    end
    $fclose(fd);
    return "";
  endfunction

  // Apply every line due by the coming edge
  function automatic void drive();
    while (starts.size() != 0 && starts[0] <= cycle) begin
      void'(starts.pop_front());
      tready = levels.pop_front();
    end
  endfunction

  always @(negedge clk) drive();

endmodule
