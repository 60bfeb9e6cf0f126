rtl/hist/thy_hist_pkg.sv
rtl/hist/thy_hist_cfg_if.sv
rtl/hist/thy_hist_record_if.sv
rtl/hist/thy_hist_point_if.sv
rtl/hist/thy_hist_bin_if.sv
rtl/hist/thy_hist_update_if.sv
rtl/hist/thy_hist_credit_if.sv
rtl/hist/thy_hist_mem_if.sv
rtl/hist/thy_hist_clear_if.sv
rtl/hist/thy_hist_bank_if.sv
rtl/hist/thy_hist_count_if.sv
rtl/hist/thy_hist_ram_1r1w.sv
rtl/hist/thy_hist_fifo.sv
rtl/hist/thy_hist_in.sv
rtl/hist/thy_hist_geom.sv
rtl/hist/thy_hist_cordic.sv
rtl/hist/thy_hist_lor_mult.sv
rtl/hist/thy_hist_lor_plane.sv
rtl/hist/thy_hist_lor.sv
rtl/hist/thy_hist_addr.sv
rtl/hist/thy_hist_rmw.sv
rtl/hist/thy_hist_clear.sv
rtl/hist/thy_hist_axi.sv
rtl/hist/thy_hist_ctrl_regs.sv
rtl/hist/thy_hist_ctrl_bank.sv
rtl/hist/thy_hist_ctrl_count.sv
rtl/hist/thy_hist_ctrl.sv
rtl/hist/thy_hist_top.sv
