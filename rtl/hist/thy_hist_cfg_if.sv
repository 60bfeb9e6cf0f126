// Histogrammer configuration and bank control

interface thy_hist_cfg_if;
  import thy_hist_pkg::*;

  // Bank control from the bank state machine
  logic                             enable;
  logic                             active_bank;
  logic                             hold;
  logic                             prompt_enable;
  logic                             delayed_enable;

  // Geometry
  logic        [      MODULES-1:0] module_enable;
  logic signed [  DOI_SCALE_W-1:0] doi_scale;
  logic signed [ DOI_OFFSET_W-1:0] doi_offset;

  // Bins
  logic        [     ANGLES_W-1:0] angles;
  logic        [     RADIAL_W-1:0] radial;
  logic        [      SCALE_W-1:0] radial_scale;
  logic signed [     CENTER_W-1:0] radial_center;
  logic        [      RINGS_W-1:0] rings;
  logic signed [       ZMIN_W-1:0] z_min;
  logic        [      SCALE_W-1:0] ring_scale;
  logic        [   TOF_BINS_W-1:0] tof_bins;
  logic        [      SCALE_W-1:0] tof_scale;
  logic signed [     CENTER_W-1:0] tof_center;
  logic        [      SCALE_W-1:0] tof_dt_scale;

  // Layout of a bank
  logic        [     STRIDE_W-1:0] kind_stride;
  logic        [     STRIDE_W-1:0] tof_stride;
  logic        [     STRIDE_W-1:0] plane_stride;
  logic        [     STRIDE_W-1:0] angle_stride;
  logic        [       ADDR_W-1:0] bank_base    [BANKS];
  logic        [       ADDR_W-1:0] bank_size;

  // Module and plane table writes
  logic                            module_write;
  logic        [     MODULE_W-1:0] module_index;
  module_entry_t                   module_entry;
  logic                            plane_write;
  logic        [PLANE_INDEX_W-1:0] plane_index;
  logic signed [PLANE_OFFSET_W-1:0] plane_offset;
  logic                            plane_valid;

  modport ctrl(
      output enable, active_bank, hold, prompt_enable, delayed_enable, module_enable, doi_scale,
      doi_offset, angles, radial, radial_scale, radial_center, rings, z_min, ring_scale, tof_bins,
      tof_scale, tof_center, tof_dt_scale, kind_stride, tof_stride, plane_stride, angle_stride,
      bank_base, bank_size, module_write, module_index, module_entry, plane_write, plane_index,
      plane_offset, plane_valid
  );
  modport unit(
      input enable, active_bank, hold, prompt_enable, delayed_enable, module_enable, doi_scale,
      doi_offset, angles, radial, radial_scale, radial_center, rings, z_min, ring_scale, tof_bins,
      tof_scale, tof_center, tof_dt_scale, kind_stride, tof_stride, plane_stride, angle_stride,
      bank_base, bank_size, module_write, module_index, module_entry, plane_write, plane_index,
      plane_offset, plane_valid
  );
endinterface
