// Clear bursts to the AXI master and their responses

interface thy_hist_clear_if;
  import thy_hist_pkg::*;

  logic              burst_valid;
  logic              burst_ready;
  logic [ADDR_W-1:0] burst_addr;
  logic              bvalid;
  logic              berror;

  modport clear_side(output burst_valid, burst_addr, input burst_ready, bvalid, berror);
  modport port_side(input burst_valid, burst_addr, output burst_ready, bvalid, berror);
endinterface
