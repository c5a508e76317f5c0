// fv_sch_ut_tb: unit test of fv_sch_cmd, the command processor of the channel scheduler
// (doc/sched.rst), on the multi-camera parameters or, with FV_SCH_UT_SENSOR, the sensor-node
// parameters. The register inputs are driven as the register file drives them; client desc,
// the error reports and the pipeline consumers are the models of fv_sch_ut_pkg; expected values
// come from the reference classes written from the specification (fv_sch_ut_geom,
// fv_sch_ut_frame, fv_sch_ut_sb). The bound checker fv_sch_chk runs throughout. Phases:
// fv_sch_ut_test (+fv_phases selects some); self-test faults: fv_sch_ut_log (+fv_break,
// +fv_expect); +fv_trace prints the slices, interrupt records and status writes. Random
// initial state and a fixed seed come from the test list; a cycle watchdog ends a hung run.
module fv_sch_ut_tb;
  import fv_ut_pkg::*;
  import fv_sch_ut_defs_pkg::*;
  import fv_sch_ut_pkg::*;

  localparam longint WATCHDOG = 3000000;  // cycles
`ifdef FV_SCH_UT_SENSOR
  localparam string NAME = "fv_sch_cmd_sensor";
`else
  localparam string NAME = "fv_sch_cmd_multicam";
`endif

  logic clk;
  logic rst_n;

  fv_sch_ut_if sif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_sch_cmd #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_reg_en          (sif.reg_en),
    .sch_reg_fme_en      (sif.reg_fme_en),
    .sch_reg_soft_rst    (sif.reg_soft_rst),
    .sch_reg_tdiv        (sif.reg_tdiv),
    .sch_reg_tdiv_wr     (sif.reg_tdiv_wr),
    .sch_reg_ch_en       (sif.reg_ch_en),
    .sch_reg_abort       (sif.reg_abort),
    .sch_reg_class       (sif.reg_class),
    .sch_reg_late_skip   (sif.reg_late_skip),
    .sch_reg_quantum     (sif.reg_quantum),
    .sch_reg_desc_base   (sif.reg_desc_base),
    .sch_reg_desc_size   (sif.reg_desc_size),
    .sch_reg_desc_size_wr(sif.reg_desc_size_wr),
    .sch_reg_desc_head   (sif.reg_desc_head),
    .sch_reg_stg_base    (sif.reg_stg_base),
    .sch_reg_stg_size    (sif.reg_stg_size),
    .sch_reg_stg_cnt     (sif.reg_stg_cnt),
    .sch_reg_save_base   (sif.reg_save_base),
    .sch_reg_level       (sif.reg_level),
    .sch_reg_cqpo        (sif.reg_cqpo),
    .sch_reg_slice_h     (sif.reg_slice_h),
    .sch_reg_rcm         (sif.reg_rcm),
    .sch_reg_bs_size     (sif.reg_bs_size),
    .sch_reg_bs_size_wr  (sif.reg_bs_size_wr),
    .sch_reg_err_clr     (sif.reg_err_clr),
    .sch_stat_tick       (sif.stat_tick),
    .sch_stat_idle       (sif.stat_idle),
    .sch_stat_tail       (sif.stat_tail),
    .sch_stat_busy       (sif.stat_busy),
    .sch_stat_need_idr   (sif.stat_need_idr),
    .sch_stat_ring_stall (sif.stat_ring_stall),
    .sch_stat_desc_empty (sif.stat_desc_empty),
    .sch_stat_preempted  (sif.stat_preempted),
    .sch_stat_last_status(sif.stat_last_status),
    .sch_stat_last_desc  (sif.stat_last_desc),
    .sch_stat_bs_wr_ptr  (sif.stat_bs_wr_ptr),
    .sch_stat_err_addr   (sif.stat_err_addr),
    .sch_stat_err_cli    (sif.stat_err_cli),
    .sch_stat_err_resp   (sif.stat_err_resp),
    .sch_stat_err_wr     (sif.stat_err_wr),
    .sch_stat_err_vld    (sif.stat_err_vld),
    .sch_stat_ref_bytes  (sif.stat_ref_bytes),
    .sch_stat_dl_miss    (sif.stat_dl_miss),
    .sch_irq_ev_valid    (sif.ev_valid),
    .sch_irq_ev_ready    (sif.ev_ready),
    .sch_irq_ev_ch       (sif.ev_ch),
    .sch_irq_ev_cause    (sif.ev_cause),
    .desc_mem_ar_valid   (sif.ar_valid),
    .desc_mem_ar_ready   (sif.ar_ready),
    .desc_mem_ar_data    (sif.ar_data),
    .mem_desc_r_valid    (sif.r_valid),
    .mem_desc_r_ready    (sif.r_ready),
    .mem_desc_r_data     (sif.r_data),
    .mem_desc_r_last     (sif.r_last),
    .mem_desc_r_resp     (sif.r_resp),
    .desc_mem_aw_valid   (sif.aw_valid),
    .desc_mem_aw_ready   (sif.aw_ready),
    .desc_mem_aw_data    (sif.aw_data),
    .desc_mem_w_valid    (sif.w_valid),
    .desc_mem_w_ready    (sif.w_ready),
    .desc_mem_w_data     (sif.w_data),
    .desc_mem_w_strb     (sif.w_strb),
    .desc_mem_w_last     (sif.w_last),
    .mem_desc_b_valid    (sif.b_valid),
    .mem_desc_b_resp     (sif.b_resp),
    .mem_sch_err_valid   (sif.err_valid),
    .mem_sch_err_ready   (sif.err_ready),
    .mem_sch_err_data    (sif.err_data),
    .sch_ftab            (sif.ftab),
    .sch_ftab_vld        (sif.ftab_vld),
    .sch_abort           (sif.sch_abort),
    .sch_src_mbc_valid   (sif.mbc_valid[0]),
    .sch_src_mbc_ready   (sif.mbc_ready[0]),
    .sch_src_mbc_data    (sif.mbc_data[0]),
    .src_sch_room2       (sif.src_room2),
    .sch_rfc_mbc_valid   (sif.mbc_valid[1]),
    .sch_rfc_mbc_ready   (sif.mbc_ready[1]),
    .sch_rfc_mbc_data    (sif.mbc_data[1]),
    .sch_nbr_mbc_valid   (sif.mbc_valid[2]),
    .sch_nbr_mbc_ready   (sif.mbc_ready[2]),
    .sch_nbr_mbc_data    (sif.mbc_data[2]),
    .sch_rfc_grp_valid   (sif.grp_valid),
    .sch_rfc_grp_ready   (sif.grp_ready),
    .sch_rfc_grp_data    (sif.grp_data),
    .sch_rc_rq_valid     (sif.rq_valid),
    .sch_rc_rq_ready     (sif.rq_ready),
    .sch_rc_rq_data      (sif.rq_data),
    .rc_sch_qp_valid     (sif.qp_valid),
    .rc_sch_qp_ready     (sif.qp_ready),
    .rc_sch_qp_data      (sif.qp_data),
    .nbr_sch_mot_valid   (sif.mot_valid),
    .nbr_sch_mot_data    (sif.mot_data),
    .dbf_sch_done_valid  (sif.dbf_done_valid),
    .dbf_sch_done_tag    (sif.dbf_done_tag),
    .nbr_sch_done_valid  (sif.nbr_done_valid),
    .nbr_sch_done_tag    (sif.nbr_done_tag),
    .vlc_sch_ovf_valid   (sif.ovf_valid),
    .vlc_sch_ovf_tag     (sif.ovf_tag),
    .nal_sch_free_valid  (sif.free_valid),
    .nal_sch_free_ch     (sif.free_ch),
    .nal_sch_free_slot   (sif.free_slot),
    .nal_sch_sdn_valid   (sif.sdn_valid),
    .nal_sch_sdn_ready   (sif.sdn_ready),
    .nal_sch_sdn_data    (sif.sdn_data),
    .nal_sch_stall_valid (sif.stall_valid),
    .nal_sch_stall_ch    (sif.stall_ch),
    .rfc_sch_fill_valid  (sif.fill_valid),
    .rfc_sch_fill_tag    (sif.fill_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    fv_sch_ut_env  env;
    fv_sch_ut_test test;
    fv_ut_report::set_name(NAME);
    env  = new(sif, WATCHDOG);
    test = new(env);
    env.init();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      env.run();
    join_none
    test.run();
    fv_sch_ut_log::check_caught();
    fv_ut_report::finish($sformatf(
                         "%s: %0d phases, %0d cycles, %0d runs, %0d status writes",
                         NAME,
                         test.done_phases,
                         env.cyc,
                         env.sb.run_ch.size(),
                         env.sb.stat_writes
                         ));
  end
endmodule
