// fv_nal_tb: unit test of the NAL packer top fv_nal (doc/ec.rst, NAL packer) at the shipped
// configuration's parameters (sensor-node with +define+FV_NAL_UT_SENSOR, else multi-camera),
// with fv_nal_chk and the common-cell checkers bound. Staging slots in a memory model with
// random row bodies (skip runs, carriers, I_PCM points, all-skipped rows) and row records in
// any order within a group; I, P and B frames with one-row, one-group and whole-frame slices,
// SPS and PPS at IDR and on request. Unless +no_abort: one frame aborted mid-slice, one
// staging read and one ring write per channel answered with SLVERR (frame then aborted).
// Every ring byte is checked against the reference model by a software reader with random
// pauses, one channel's reader held so that its ring stays full while the others pack; WPTR,
// slice-done records, slice table, slot release order (fv_nal_ut_env). Phases of their own
// tests by plusarg (fv_nal_ut_env): +decerr, +ovf, +en_rise, +reset_mid, +wrap_bins, +tput
// (+tput_target), +ring_fill. Random initial state from the build and run flags; cycle
// watchdog; 2 ns clock.
module fv_nal_tb;
  import fv_ut_pkg::*;
  import fv_nal_ut_defs_pkg::*;
  import fv_nal_ut_pkg::*;

  logic         clk;
  fv_nal_ut_env env;

  fv_nal_if nif (.clk(clk));

  fv_nal #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT)
  ) u_dut (
    .clk                (clk),
    .rst_n              (nif.rst_n),
    .sch_ftab           (nif.sch_ftab),
    .sch_ftab_vld       (nif.sch_ftab_vld),
    .sch_abort          (nif.sch_abort),
    .sch_reg_ch_en      (nif.sch_reg_ch_en),
    .sch_reg_stg_cnt    (nif.sch_reg_stg_cnt),
    .sch_reg_bs_base    (nif.sch_reg_bs_base),
    .sch_reg_bs_size    (nif.sch_reg_bs_size),
    .sch_reg_bs_rd_ptr  (nif.sch_reg_bs_rd_ptr),
    .sch_reg_bs_size_wr (nif.sch_reg_bs_size_wr),
    .vlc_nal_row_valid  (nif.row_valid),
    .vlc_nal_row_ready  (nif.row_ready),
    .vlc_nal_row_data   (nif.row_data),
    .nal_sch_free_valid (nif.free_valid),
    .nal_sch_free_ch    (nif.free_ch),
    .nal_sch_free_slot  (nif.free_slot),
    .nal_sch_sdn_valid  (nif.sdn_valid),
    .nal_sch_sdn_ready  (nif.sdn_ready),
    .nal_sch_sdn_data   (nif.sdn_data),
    .nal_sch_stall_valid(nif.stall_valid),
    .nal_sch_stall_ch   (nif.stall_ch),
    .stgr_mem_ar_valid  (nif.ar_valid),
    .stgr_mem_ar_ready  (nif.ar_ready),
    .stgr_mem_ar_data   (nif.ar_data),
    .mem_stgr_r_valid   (nif.r_valid),
    .mem_stgr_r_ready   (nif.r_ready),
    .mem_stgr_r_data    (nif.r_data),
    .mem_stgr_r_last    (nif.r_last),
    .mem_stgr_r_resp    (nif.r_resp),
    .bsw_mem_aw_valid   (nif.aw_valid),
    .bsw_mem_aw_ready   (nif.aw_ready),
    .bsw_mem_aw_data    (nif.aw_data),
    .bsw_mem_w_valid    (nif.w_valid),
    .bsw_mem_w_ready    (nif.w_ready),
    .bsw_mem_w_data     (nif.w_data),
    .bsw_mem_w_strb     (nif.w_strb),
    .bsw_mem_w_last     (nif.w_last),
    .mem_bsw_b_valid    (nif.b_valid),
    .mem_bsw_b_resp     (nif.b_resp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
`ifdef FV_NAL_UT_SENSOR
    fv_ut_report::set_name("fv_nal_sensor");
`else
    fv_ut_report::set_name("fv_nal_multicam");
`endif
    env = new(nif);
    env.run();
  end
endmodule
