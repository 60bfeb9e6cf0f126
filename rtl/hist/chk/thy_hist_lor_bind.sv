// Line of response unit checker binding

bind thy_hist_lor thy_hist_lor_chk #(
    .LATENCY(LOR_LATENCY)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .point_valid(point.valid),
    .point_cause(point.cause),
    .point_bank (point.bank),
    .point_kind (point.kind),
    .point_a_x  (point.point_a.x),
    .point_a_y  (point.point_a.y),
    .point_b_x  (point.point_b.x),
    .point_b_y  (point.point_b.y),
    .fold_valid (valid_q[1]),
    .fold_cause (tag_q[1].cause),
    .fold_x     (x[0]),
    .fold_y     (y[0]),
    .angles     (cfg.angles),
    .radial     (cfg.radial),
    .tof_bins   (cfg.tof_bins),
    .bin_valid  (bin.valid),
    .bin_cause  (bin.cause),
    .bin_bank   (bin.bank),
    .bin_kind   (bin.bin.kind),
    .bin_tof    (bin.bin.tof),
    .bin_angle  (bin.bin.angle),
    .bin_radial (bin.bin.radial),
    .lor_held   (count.lor_held)
);
