// Geometry unit checker binding

bind thy_hist_geom thy_hist_geom_chk #(
    .LATENCY(GEOM_LATENCY)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .record_valid (record.valid),
    .record_cause (record.cause),
    .record_bank  (record.record.bank),
    .record_kind  (record.record.kind),
    .record_dt    (record.record.dt),
    .module_a     (record.record.side_a.module_index),
    .module_b     (record.record.side_b.module_index),
    .module_enable(cfg.module_enable),
    .point_valid  (point.valid),
    .point_cause  (point.cause),
    .point_bank   (point.bank),
    .point_kind   (point.kind),
    .point_dt     (point.dt),
    .geom_held    (count.geom_held)
);
