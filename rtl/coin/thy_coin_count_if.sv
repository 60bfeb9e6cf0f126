// Counter strobes and busy flags

interface thy_coin_count_if;
  import thy_coin_pkg::*;

  // Ports and checks
  logic [N_STREAMS-1:0] take;
  logic [N_STREAMS-1:0] drop_buffer;
  logic [N_STREAMS-1:0] drop_disabled;
  logic                 verdict_valid;
  verdict_e             verdict;
  logic [ STREAM_W-1:0] verdict_stream;

  // Merge
  logic                 merged;

  // Groups
  logic                 prompt_close;
  logic [ MEMBER_W-1:0] prompt_size;
  logic [ MEMBER_W-1:0] open_members;
  logic                 prompt_refused;
  logic                 delayed_close;
  logic [ MEMBER_W-1:0] delayed_size;
  logic                 delayed_refused;

  // Activity
  logic                 in_busy;
  logic                 store_busy;
  logic                 merge_busy;
  logic                 prompt_busy;
  logic                 delay_busy;

  modport in(
      output take, drop_buffer, drop_disabled, verdict_valid, verdict, verdict_stream,
      output in_busy
  );
  modport store(output store_busy);
  modport merge(output merged, merge_busy);
  modport prompt(output prompt_close, prompt_size, open_members, prompt_refused, prompt_busy);
  modport delay(output delayed_close, delayed_size, delayed_refused, delay_busy);
  modport ctrl(
      input take, drop_buffer, drop_disabled, verdict_valid, verdict, verdict_stream,
      input merged, prompt_close, prompt_size, open_members, prompt_refused,
      input delayed_close, delayed_size, delayed_refused,
      input in_busy, store_busy, merge_busy, prompt_busy, delay_busy
  );
endinterface
