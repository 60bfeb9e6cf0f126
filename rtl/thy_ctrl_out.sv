// Output credits, packer and record FIFO

module thy_ctrl_out
  import thy_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           thy_launch_if.dst                         launch,
           thy_result_if.dst                         result,
           thy_time_if.dst                           time_in,
    output logic                                     m_axis_tvalid,
    input  logic                                     m_axis_tready,
    output logic             [           AXIS_W-1:0] m_axis_tdata,
    output logic                                     m_axis_tlast,
    output logic             [$clog2(CREDITS+1)-1:0] credits_used,
    output logic                                     record_taken,
    output logic                                     write_pending
);

  localparam int unsigned CREDIT_COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned OUT_DEPTH = CREDITS;

  typedef struct packed {
    logic [ESUM_W-1:0]   energy;
    logic [SATCNT_W-1:0] sat_count;
  } descriptor_t;

  // Credit count
  logic [CREDIT_COUNT_W-1:0] used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (launch.valid && !record_taken) begin
      used_q <= used_q + 1'b1;
    end else if (record_taken && !launch.valid) begin
      used_q <= used_q - 1'b1;
    end
  end

  assign launch.credit_avail = used_q < CREDIT_COUNT_W'(CREDITS);
  assign credits_used        = used_q;

  // Pack when the search and time results meet
  logic pack;

  assign pack = result.valid && time_in.valid;

  // Descriptors of launched events
  descriptor_t launch_descriptor;
  descriptor_t head_descriptor;
  logic descriptor_empty;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic descriptor_full;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL // level is not needed here
  logic [CREDIT_COUNT_W-1:0] descriptor_count;
  // verilator lint_on UNUSEDSIGNAL

  assign launch_descriptor = '{energy: launch.energy, sat_count: launch.sat_count};

  thy_fifo #(
      .WIDTH($bits(descriptor_t)),
      .DEPTH(CREDITS)
  ) u_descriptors (
      .clk  (clk),
      .rst_n(rst_n),
      .push (launch.valid),
      .wdata(launch_descriptor),
      .pop  (pack),
      .rdata(head_descriptor),
      .empty(descriptor_empty),
      .full (descriptor_full),
      .count(descriptor_count)
  );

  assign write_pending = !descriptor_empty;

  // Pack the record
  thy_record_t record;

  always_comb begin
    record            = '0;
    record.pos_x      = result.pos_x;
    record.pos_y      = result.pos_y;
    record.time_value = time_in.time_value;
    record.time_valid = time_in.time_valid;
    record.recentered = result.recentered;
    record.doi        = result.doi;
    record.sat_count  = head_descriptor.sat_count;
    record.energy     = ENERGY_FIELD_W'(head_descriptor.energy);
    record.nearest    = NEAREST_FIELD_W'(result.nearest);
    record.quality    = QUALITY_FIELD_W'(result.quality);
  end

  // Output FIFO
  logic out_empty;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic out_full;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL // level is not needed here
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXIS_W-1:0] out_head;

  thy_fifo #(
      .WIDTH(AXIS_W),
      .DEPTH(OUT_DEPTH)
  ) u_records (
      .clk  (clk),
      .rst_n(rst_n),
      .push (pack),
      .wdata(record),
      .pop  (record_taken),
      .rdata(out_head),
      .empty(out_empty),
      .full (out_full),
      .count(out_count)
  );

  // Hold tvalid low during reset, including its first cycle
  assign m_axis_tvalid = !out_empty && rst_n;
  assign m_axis_tdata  = out_head;
  assign m_axis_tlast  = m_axis_tvalid;
  assign record_taken  = m_axis_tvalid && m_axis_tready;

endmodule
