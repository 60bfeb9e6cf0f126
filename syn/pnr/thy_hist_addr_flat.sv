// Histogrammer bin address unit with flat ports

module thy_hist_addr_flat
  import thy_hist_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic    [STRIDE_W-1:0]                    cfg_kind_stride,
    input  logic    [STRIDE_W-1:0]                    cfg_tof_stride,
    input  logic    [STRIDE_W-1:0]                    cfg_plane_stride,
    input  logic    [STRIDE_W-1:0]                    cfg_angle_stride,
    input  logic    [   BANKS-1:0][       ADDR_W-1:0] cfg_bank_base,
    input  logic    [  ADDR_W-1:0]                    cfg_bank_size,
    input  logic                                      bin_valid,
    input  cause_e                                    bin_cause,
    input  logic                                      bin_bank,
    input  bin_t                                      bin_bin,
    output logic                                      update_valid,
    input  logic                                      update_ready,
    output update_t                                   update_update,
    output logic                                      credit_reject,
    output logic                                      credit_pop,
    output logic                                      count_reject,
    output logic                                      count_reject_bank,
    output cause_e                                    count_reject_cause,
    output logic    [   BANKS-1:0][OUTSTANDING_W-1:0] count_addr_held
);

  thy_hist_cfg_if cfg ();
  thy_hist_bin_if bin ();
  thy_hist_update_if update ();
  thy_hist_credit_if credit ();
  thy_hist_count_if count ();

  // Bank layout in
  assign cfg.kind_stride  = cfg_kind_stride;
  assign cfg.tof_stride   = cfg_tof_stride;
  assign cfg.plane_stride = cfg_plane_stride;
  assign cfg.angle_stride = cfg_angle_stride;
  assign cfg.bank_size    = cfg_bank_size;
  for (genvar index = 0; index < BANKS; index++) begin : g_base
    assign cfg.bank_base[index] = cfg_bank_base[index];
  end

  // Bins and FIFO ready in
  assign bin.valid    = bin_valid;
  assign bin.cause    = bin_cause;
  assign bin.bank     = bin_bank;
  assign bin.bin      = bin_bin;
  assign update.ready = update_ready;

  thy_hist_addr u_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .bin   (bin),
      .update(update),
      .credit(credit),
      .count (count)
  );

  // Updates, credits and rejects out
  assign update_valid       = update.valid;
  assign update_update      = update.update;
  assign credit_reject      = credit.reject;
  assign credit_pop         = credit.pop;
  assign count_reject       = count.reject;
  assign count_reject_bank  = count.reject_bank;
  assign count_reject_cause = count.reject_cause;
  assign count_addr_held    = count.addr_held;

endmodule
