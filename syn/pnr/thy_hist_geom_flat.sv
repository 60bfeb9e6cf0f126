// Histogrammer point unit with flat ports

module thy_hist_geom_flat
  import thy_hist_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic          [     MODULES-1:0]                    cfg_module_enable,
    input  logic signed   [ DOI_SCALE_W-1:0]                    cfg_doi_scale,
    input  logic signed   [DOI_OFFSET_W-1:0]                    cfg_doi_offset,
    input  logic                                                cfg_module_write,
    input  logic          [    MODULE_W-1:0]                    cfg_module_index,
    input  module_entry_t                                       cfg_module_entry,
    input  logic                                                record_valid,
    input  cause_e                                              record_cause,
    input  record_t                                             record_record,
    output logic                                                point_valid,
    output cause_e                                              point_cause,
    output logic                                                point_bank,
    output logic                                                point_kind,
    output logic signed   [        DT_W-1:0]                    point_dt,
    output point_t                                              point_a,
    output point_t                                              point_b,
    output logic          [       BANKS-1:0][OUTSTANDING_W-1:0] count_geom_held
);

  thy_hist_cfg_if cfg ();
  thy_hist_record_if record ();
  thy_hist_point_if point ();
  thy_hist_count_if count ();

  // Module settings, table writes and records in
  assign cfg.module_enable = cfg_module_enable;
  assign cfg.doi_scale     = cfg_doi_scale;
  assign cfg.doi_offset    = cfg_doi_offset;
  assign cfg.module_write  = cfg_module_write;
  assign cfg.module_index  = cfg_module_index;
  assign cfg.module_entry  = cfg_module_entry;
  assign record.valid      = record_valid;
  assign record.cause      = record_cause;
  assign record.record     = record_record;

  thy_hist_geom u_geom (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .record(record),
      .point (point),
      .count (count)
  );

  // Points and held records out
  assign point_valid     = point.valid;
  assign point_cause     = point.cause;
  assign point_bank      = point.bank;
  assign point_kind      = point.kind;
  assign point_dt        = point.dt;
  assign point_a         = point.point_a;
  assign point_b         = point.point_b;
  assign count_geom_held = count.geom_held;

endmodule
