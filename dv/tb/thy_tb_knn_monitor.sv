// Selector result monitor

module thy_tb_knn_monitor
  import thy_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           valid,
    input logic [KCODE_W-1:0]             kcode,
    input logic [  K_MAX-1:0][DIST_W-1:0] entry_dist,
    input logic [  K_MAX-1:0][ IDX_W-1:0] entry_index
);

  int fd;
  longint results;

  // Open neighbors.txt in the output folder
  initial begin
    string folder;

    results = 0;
    if (!$value$plusargs("outdir=%s", folder) && !$value$plusargs("test=%s", folder)) folder = ".";
    fd = $fopen({folder, "/neighbors.txt"}, "w");
    if (fd == 0) $display("thy_tb_knn_monitor: cannot write %s/neighbors.txt", folder);
  end

  // Write one line per search result
  always @(posedge clk) begin
    if (rst_n && valid && fd != 0) begin
      string line;

      line = $sformatf("%0d", kcode);
      for (int i = 0; i < K_MAX; i++) begin
        line = {line, $sformatf(" %0d %0d", entry_index[i], entry_dist[i])};
      end
      $fdisplay(fd, "%s", line);
      $fflush(fd);
      results++;
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
