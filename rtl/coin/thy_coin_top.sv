// Coincidence processor top level

module thy_coin_top
  import thy_coin_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sync,
    input  logic [          N_STREAMS-1:0] s_axis_tvalid,
    output logic [          N_STREAMS-1:0] s_axis_tready,
    input  logic [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic [         AXIS_OUT_W-1:0] m_axis_tdata,
    output logic                           m_axis_tlast,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [         APB_ADDR_W-1:0] paddr,
    input  logic [                   31:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [                   31:0] prdata,
    output logic                           pready,
    output logic                           pslverr
);

  // Unit links
  thy_coin_cfg_if cfg ();
  thy_coin_store_if store ();
  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_merged_if merged ();
  thy_coin_opener_if opener ();
  thy_coin_accept_if prompt_accept ();
  thy_coin_accept_if delay_accept ();
  thy_coin_record_if prompt_record ();
  thy_coin_record_if delay_record ();
  thy_coin_count_if count ();

  // Ports, arbiter and checks
  thy_coin_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .cfg          (cfg),
      .store        (store),
      .count        (count)
  );

  // Regions and leaf buffers
  thy_coin_store u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .store  (store),
      .leaf   (leaf),
      .payload(payload),
      .count  (count)
  );

  // Merge tree
  thy_coin_merge u_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .leaf   (leaf),
      .payload(payload),
      .merged (merged),
      .count  (count)
  );

  // Prompt groups and their pairs
  thy_coin_prompt u_prompt (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .merged(merged),
      .opener(opener),
      .accept(prompt_accept),
      .record(prompt_record),
      .count (count)
  );

  // Delayed groups and their pairs
  thy_coin_delay u_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .merged(merged),
      .opener(opener),
      .accept(delay_accept),
      .record(delay_record),
      .count (count)
  );

  // Registers, counters and output
  thy_coin_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync         (sync),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .cfg          (cfg),
      .prompt_accept(prompt_accept),
      .delay_accept (delay_accept),
      .prompt_record(prompt_record),
      .delay_record (delay_record),
      .count        (count)
  );

endmodule
