// Histogrammer control unit with flat ports

module thy_hist_ctrl_flat
  import thy_hist_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           frame,
    output logic                                           irq,
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic          [    APB_ADDR_W-1:0]             paddr,
    input  logic          [              31:0]             pwdata,
    input  logic          [               3:0]             pstrb,
    input  logic          [               2:0]             pprot,
    output logic          [              31:0]             prdata,
    output logic                                           pready,
    output logic                                           pslverr,
    output logic                                           cfg_enable,
    output logic                                           cfg_active_bank,
    output logic                                           cfg_hold,
    output logic                                           cfg_prompt_enable,
    output logic                                           cfg_delayed_enable,
    output logic          [       MODULES-1:0]             cfg_module_enable,
    output logic signed   [   DOI_SCALE_W-1:0]             cfg_doi_scale,
    output logic signed   [  DOI_OFFSET_W-1:0]             cfg_doi_offset,
    output logic          [      ANGLES_W-1:0]             cfg_angles,
    output logic          [      RADIAL_W-1:0]             cfg_radial,
    output logic          [       SCALE_W-1:0]             cfg_radial_scale,
    output logic signed   [      CENTER_W-1:0]             cfg_radial_center,
    output logic          [       RINGS_W-1:0]             cfg_rings,
    output logic signed   [        ZMIN_W-1:0]             cfg_z_min,
    output logic          [       SCALE_W-1:0]             cfg_ring_scale,
    output logic          [    TOF_BINS_W-1:0]             cfg_tof_bins,
    output logic          [       SCALE_W-1:0]             cfg_tof_scale,
    output logic signed   [      CENTER_W-1:0]             cfg_tof_center,
    output logic          [       SCALE_W-1:0]             cfg_tof_dt_scale,
    output logic          [      STRIDE_W-1:0]             cfg_kind_stride,
    output logic          [      STRIDE_W-1:0]             cfg_tof_stride,
    output logic          [      STRIDE_W-1:0]             cfg_plane_stride,
    output logic          [      STRIDE_W-1:0]             cfg_angle_stride,
    output logic          [         BANKS-1:0][ADDR_W-1:0] cfg_bank_base,
    output logic          [        ADDR_W-1:0]             cfg_bank_size,
    output logic                                           cfg_module_write,
    output logic          [      MODULE_W-1:0]             cfg_module_index,
    output module_entry_t                                  cfg_module_entry,
    output logic                                           cfg_plane_write,
    output logic          [ PLANE_INDEX_W-1:0]             cfg_plane_index,
    output logic signed   [PLANE_OFFSET_W-1:0]             cfg_plane_offset,
    output logic                                           cfg_plane_valid,
    output logic                                           bank_start,
    output logic                                           bank_bank,
    output logic          [        ADDR_W-1:0]             bank_base,
    output logic          [        ADDR_W-1:0]             bank_size,
    input  logic                                           bank_busy,
    input  logic                                           bank_done,
    input  logic                                           bank_error,
    input  logic                                           count_accept,
    input  logic                                           count_accept_bank,
    input  logic          [    REC_TIME_W-1:0]             count_accept_time,
    input  logic                                           count_discard,
    input  logic                                           count_reject,
    input  logic                                           count_reject_bank,
    input  cause_e                                         count_reject_cause,
    input  logic                                           count_binned,
    input  logic                                           count_binned_bank,
    input  logic                                           count_binned_kind,
    input  logic                                           count_written,
    input  logic                                           count_written_bank,
    input  logic          [      RETIRE_W-1:0]             count_written_amount,
    input  logic                                           count_saturated,
    input  logic                                           count_saturated_bank,
    input  logic          [      RETIRE_W-1:0]             count_saturated_amount,
    input  logic                                           count_lost_read,
    input  logic                                           count_lost_read_bank,
    input  logic          [      RETIRE_W-1:0]             count_lost_read_amount,
    input  logic                                           count_lost_write,
    input  logic                                           count_lost_write_bank,
    input  logic          [      RETIRE_W-1:0]             count_lost_write_amount,
    input  logic                                           count_table_empty,
    input  logic                                           count_protocol_error
);

  thy_hist_cfg_if cfg ();
  thy_hist_bank_if bank_link ();
  thy_hist_count_if count ();

  // Clear completion in
  assign bank_link.busy          = bank_busy;
  assign bank_link.done          = bank_done;
  assign bank_link.error         = bank_error;

  // Counted events in
  assign count.accept            = count_accept;
  assign count.accept_bank       = count_accept_bank;
  assign count.accept_time       = count_accept_time;
  assign count.discard           = count_discard;
  assign count.reject            = count_reject;
  assign count.reject_bank       = count_reject_bank;
  assign count.reject_cause      = count_reject_cause;
  assign count.binned            = count_binned;
  assign count.binned_bank       = count_binned_bank;
  assign count.binned_kind       = count_binned_kind;
  assign count.written           = count_written;
  assign count.written_bank      = count_written_bank;
  assign count.written_amount    = count_written_amount;
  assign count.saturated         = count_saturated;
  assign count.saturated_bank    = count_saturated_bank;
  assign count.saturated_amount  = count_saturated_amount;
  assign count.lost_read         = count_lost_read;
  assign count.lost_read_bank    = count_lost_read_bank;
  assign count.lost_read_amount  = count_lost_read_amount;
  assign count.lost_write        = count_lost_write;
  assign count.lost_write_bank   = count_lost_write_bank;
  assign count.lost_write_amount = count_lost_write_amount;
  assign count.table_empty       = count_table_empty;
  assign count.protocol_error    = count_protocol_error;

  thy_hist_ctrl u_ctrl (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame),
      .irq    (irq),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .cfg    (cfg),
      .bank   (bank_link),
      .count  (count)
  );

  // Bank control and settings out
  assign cfg_enable         = cfg.enable;
  assign cfg_active_bank    = cfg.active_bank;
  assign cfg_hold           = cfg.hold;
  assign cfg_prompt_enable  = cfg.prompt_enable;
  assign cfg_delayed_enable = cfg.delayed_enable;
  assign cfg_module_enable  = cfg.module_enable;
  assign cfg_doi_scale      = cfg.doi_scale;
  assign cfg_doi_offset     = cfg.doi_offset;
  assign cfg_angles         = cfg.angles;
  assign cfg_radial         = cfg.radial;
  assign cfg_radial_scale   = cfg.radial_scale;
  assign cfg_radial_center  = cfg.radial_center;
  assign cfg_rings          = cfg.rings;
  assign cfg_z_min          = cfg.z_min;
  assign cfg_ring_scale     = cfg.ring_scale;
  assign cfg_tof_bins       = cfg.tof_bins;
  assign cfg_tof_scale      = cfg.tof_scale;
  assign cfg_tof_center     = cfg.tof_center;
  assign cfg_tof_dt_scale   = cfg.tof_dt_scale;
  assign cfg_kind_stride    = cfg.kind_stride;
  assign cfg_tof_stride     = cfg.tof_stride;
  assign cfg_plane_stride   = cfg.plane_stride;
  assign cfg_angle_stride   = cfg.angle_stride;
  for (genvar index = 0; index < BANKS; index++) begin : g_base
    assign cfg_bank_base[index] = cfg.bank_base[index];
  end
  assign cfg_bank_size    = cfg.bank_size;

  // Table writes out
  assign cfg_module_write = cfg.module_write;
  assign cfg_module_index = cfg.module_index;
  assign cfg_module_entry = cfg.module_entry;
  assign cfg_plane_write  = cfg.plane_write;
  assign cfg_plane_index  = cfg.plane_index;
  assign cfg_plane_offset = cfg.plane_offset;
  assign cfg_plane_valid  = cfg.plane_valid;

  // Clear commands out
  assign bank_start       = bank_link.start;
  assign bank_bank        = bank_link.bank;
  assign bank_base        = bank_link.base;
  assign bank_size        = bank_link.size;

endmodule
