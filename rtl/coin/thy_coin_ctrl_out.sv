// Coincidence processor output arbiter and record FIFO

module thy_coin_ctrl_out
  import thy_coin_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           thy_coin_record_if.dst                  prompt_record,
           thy_coin_record_if.dst                  delay_record,
    output logic                                   m_axis_tvalid,
    input  logic                                   m_axis_tready,
    output logic                  [AXIS_OUT_W-1:0] m_axis_tdata,
    output logic                                   m_axis_tlast,
    output logic                                   prompt_taken,
    output logic                                   delayed_taken,
    output logic                                   out_empty
);

  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH + 1);

  // FIFO state
  logic [OUT_DEPTH-1:0][AXIS_OUT_W-1:0] entry_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic out_full;
  logic push;
  logic pop;
  logic [AXIS_OUT_W-1:0] push_data;

  assign out_empty = level_q == '0;
  assign out_full  = level_q == LEVEL_W'(OUT_DEPTH);

  // Take the two kinds in turn. Ready follows the FIFO level, not the sink, to keep
  // m_axis_tready off the stall paths of the pair units.
  logic prefer_delayed_q;

  assign prompt_record.ready = !out_full && !(delay_record.valid && prefer_delayed_q);
  assign delay_record.ready = !out_full && !(prompt_record.valid && !prefer_delayed_q);
  assign prompt_taken = prompt_record.valid && prompt_record.ready;
  assign delayed_taken = delay_record.valid && delay_record.ready;
  assign push = prompt_taken || delayed_taken;
  assign push_data = prompt_taken ? prompt_record.data : delay_record.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_delayed_q <= 1'b0;
    end else if (prompt_taken) begin
      prefer_delayed_q <= 1'b1;
    end else if (delayed_taken) begin
      prefer_delayed_q <= 1'b0;
    end
  end

  // Advance a pointer with wrap
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(OUT_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Store the records
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

  // Advance the pointers and the level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Hold tvalid low while reset is asserted, since the level clears only at its first edge
  assign m_axis_tvalid = !out_empty && rst_n;
  assign m_axis_tdata  = entry_q[read_ptr_q];
  assign m_axis_tlast  = m_axis_tvalid;
  assign pop           = m_axis_tvalid && m_axis_tready;

endmodule
