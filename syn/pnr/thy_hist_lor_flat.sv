// Histogrammer bin unit with flat ports

module thy_hist_lor_flat
  import thy_hist_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic        [      ANGLES_W-1:0]                    cfg_angles,
    input  logic        [      RADIAL_W-1:0]                    cfg_radial,
    input  logic        [       SCALE_W-1:0]                    cfg_radial_scale,
    input  logic signed [      CENTER_W-1:0]                    cfg_radial_center,
    input  logic        [       RINGS_W-1:0]                    cfg_rings,
    input  logic signed [        ZMIN_W-1:0]                    cfg_z_min,
    input  logic        [       SCALE_W-1:0]                    cfg_ring_scale,
    input  logic        [    TOF_BINS_W-1:0]                    cfg_tof_bins,
    input  logic        [       SCALE_W-1:0]                    cfg_tof_scale,
    input  logic signed [      CENTER_W-1:0]                    cfg_tof_center,
    input  logic        [       SCALE_W-1:0]                    cfg_tof_dt_scale,
    input  logic                                                cfg_plane_write,
    input  logic        [ PLANE_INDEX_W-1:0]                    cfg_plane_index,
    input  logic signed [PLANE_OFFSET_W-1:0]                    cfg_plane_offset,
    input  logic                                                cfg_plane_valid,
    input  logic                                                point_valid,
    input  cause_e                                              point_cause,
    input  logic                                                point_bank,
    input  logic                                                point_kind,
    input  logic signed [          DT_W-1:0]                    point_dt,
    input  point_t                                              point_a,
    input  point_t                                              point_b,
    output logic                                                bin_valid,
    output cause_e                                              bin_cause,
    output logic                                                bin_bank,
    output bin_t                                                bin_bin,
    output logic        [         BANKS-1:0][OUTSTANDING_W-1:0] count_lor_held
);

  thy_hist_cfg_if cfg ();
  thy_hist_point_if point ();
  thy_hist_bin_if bin ();
  thy_hist_count_if count ();

  // Bin and plane settings in
  assign cfg.angles        = cfg_angles;
  assign cfg.radial        = cfg_radial;
  assign cfg.radial_scale  = cfg_radial_scale;
  assign cfg.radial_center = cfg_radial_center;
  assign cfg.rings         = cfg_rings;
  assign cfg.z_min         = cfg_z_min;
  assign cfg.ring_scale    = cfg_ring_scale;
  assign cfg.tof_bins      = cfg_tof_bins;
  assign cfg.tof_scale     = cfg_tof_scale;
  assign cfg.tof_center    = cfg_tof_center;
  assign cfg.tof_dt_scale  = cfg_tof_dt_scale;
  assign cfg.plane_write   = cfg_plane_write;
  assign cfg.plane_index   = cfg_plane_index;
  assign cfg.plane_offset  = cfg_plane_offset;
  assign cfg.plane_valid   = cfg_plane_valid;

  // Points in
  assign point.valid       = point_valid;
  assign point.cause       = point_cause;
  assign point.bank        = point_bank;
  assign point.kind        = point_kind;
  assign point.dt          = point_dt;
  assign point.point_a     = point_a;
  assign point.point_b     = point_b;

  thy_hist_lor u_lor (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .point(point),
      .bin  (bin),
      .count(count)
  );

  // Bins and held records out
  assign bin_valid      = bin.valid;
  assign bin_cause      = bin.cause;
  assign bin_bank       = bin.bank;
  assign bin_bin        = bin.bin;
  assign count_lor_held = count.lor_held;

endmodule
