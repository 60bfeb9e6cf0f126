// Port monitors

module thy_coin_tb_monitor
  import thy_coin_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             sync,
    input longint                           cycle,
    input logic   [          N_STREAMS-1:0] s_axis_tvalid,
    input logic   [          N_STREAMS-1:0] s_axis_tready,
    input logic   [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata,
    input logic                             m_axis_tvalid,
    input logic                             m_axis_tready,
    input logic   [         AXIS_OUT_W-1:0] m_axis_tdata,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic   [         APB_ADDR_W-1:0] paddr,
    input logic   [                   31:0] pwdata,
    input logic   [                    3:0] pstrb,
    input logic   [                   31:0] prdata,
    input logic                             pready,
    input logic                             pslverr
);

  int reset_fd;
  int take_fd;
  int sync_fd;
  int apb_fd;
  int record_fd;
  int sink_fd;
  bit opened;

  longint reset_start;
  bit ready_seen;
  longint last_handshake;
  longint takes;
  longint records;
  longint accesses;

  // Open the monitor files in the test folder
  function automatic string open(input string dir);
    string names[6];
    int fds[6];

    opened = 1'b0;
    names = '{
        "mon_reset.txt",
        "mon_take.txt",
        "mon_sync.txt",
        "mon_apb.txt",
        "mon_record.txt",
        "mon_sink.txt"
    };
    foreach (names[i]) begin
      fds[i] = $fopen({dir, "/", names[i]}, "w");
      if (fds[i] == 0) return {"cannot write ", dir, "/", names[i]};
    end
    reset_fd = fds[0];
    take_fd = fds[1];
    sync_fd = fds[2];
    apb_fd = fds[3];
    record_fd = fds[4];
    sink_fd = fds[5];
    opened = 1'b1;

    reset_start = -1;
    ready_seen = 1'b1;
    last_handshake = -1;
    takes = 0;
    records = 0;
    accesses = 0;
    return "";
  endfunction

  // Close the open reset span and every file
  function automatic void close(input longint last);
    if (!opened) return;
    opened = 1'b0;
    if (reset_start >= 0) $fdisplay(reset_fd, "%0d %0d", reset_start, last);
    $fclose(reset_fd);
    $fclose(take_fd);
    $fclose(sync_fd);
    $fclose(apb_fd);
    $fclose(record_fd);
    $fclose(sink_fd);
  endfunction

  // Log every edge
  always @(posedge clk) begin
    if (opened) begin
      if (!rst_n && reset_start < 0) reset_start = cycle;
      if (rst_n && reset_start >= 0) begin
        $fdisplay(reset_fd, "%0d %0d", reset_start, cycle - 1);
        reset_start = -1;
      end

      if (sync) $fdisplay(sync_fd, "%0d", cycle);

      if (m_axis_tready != ready_seen) begin
        $fdisplay(sink_fd, "%0d %0d", cycle, m_axis_tready);
        ready_seen = m_axis_tready;
      end

      if ((s_axis_tvalid & s_axis_tready) != '0) begin
        for (int s = 0; s < N_STREAMS; s++) begin
          if (s_axis_tvalid[s] && s_axis_tready[s]) begin
            $fdisplay(take_fd, "%0d %0d %032h", cycle, s, s_axis_tdata[s*AXIS_IN_W+:AXIS_IN_W]);
            takes++;
          end
        end
        last_handshake = cycle;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        $fdisplay(record_fd, "%0d %064h", cycle, m_axis_tdata);
        records++;
        last_handshake = cycle;
      end

      if (psel && penable && pready) begin
        if (pwrite)
          $fdisplay(apb_fd, "%0d W %03h %08h %01h %0d", cycle, paddr, pwdata, pstrb, pslverr);
        else $fdisplay(apb_fd, "%0d R %03h %08h %0d", cycle, paddr, prdata, pslverr);
        accesses++;
        last_handshake = cycle;
      end
    end
  end

endmodule
