// fv_vlc_pack_tb: unit test of the row staging and packer path (128-bit memory port):
// fv_vlc_pack, the bit packer and row staging writer, then fv_nal_ep (start codes, emulation
// prevention) and fv_nal_ring (bitstream ring writer). Rows of random data pairs (0 to 32
// bits, half of the rows zero-rich), uncounted pairs, carrier insertion points and I_PCM
// alignment points on four interleaved row contexts; slot bodies, headers, I_PCM point tables
// and row records against the reference model's bit writer over DPI-C and the slot layout of
// doc/formats.rst; slot overflow. Each checked row's staged body then forms one NAL unit, and
// NAL units form slices on three rings of 4,096 to 5,120 bytes: the bytes read from each ring
// across its end against the model's NAL writer (start codes, emulation prevention), the
// slice-done records and the ring-full wait (slow software reader). The join of rows into
// slices (doc/algorithms-coding.rst, row staging and joining) belongs to the packer top, which
// is not written: a NAL unit here is one row's body with rbsp_trailing_bits. With +nal_hdr
// (test fv_vlc_pack_hdr) fv_nal_hdr is in the path too: each row's body becomes the slice data
// of one slice after fv_nal_hdr's slice header (random fields: I, P and B slices, a quarter of
// the I slices non-IDR), a third of the slices after
// its SPS and PPS, all against the model's header writer. Random
// back-pressure on every stream and random write-response latency; one reset in the middle of
// traffic; cycle watchdog.
module fv_vlc_pack_tb;
  import fv_ut_pkg::*;
  import fv_ec_ut_pkg::*;

  localparam int WATCHDOG = 1000000;  // cycles
  localparam int ROWS = 600;

  logic           clk;
  logic           rst_n;
  fv_vlc_pack_sb  sb;
  fv_vlc_pack_drv drv;
  fv_vlc_pack_mem mem;
  fv_vlc_pack_mon mon;

  fv_vlc_pack_if pif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_vlc_pack #(
    .DATA_W(128),
    .ADDR_W(40),
    .CH_W  (3),
    .FTAG_W(2),
    .TAG_W (4)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .vlc_pr_valid    (pif.pr_valid),
    .vlc_pr_ready    (pif.pr_ready),
    .vlc_pr_code     (pif.pr_code),
    .vlc_pr_len      (pif.pr_len),
    .vlc_pr_tag      (pif.pr_tag),
    .vlc_rb_valid    (pif.rb_valid),
    .vlc_rb_ready    (pif.rb_ready),
    .vlc_rb_base     (pif.rb_base),
    .vlc_rb_size     (pif.rb_size),
    .vlc_rb_bofs     (pif.rb_bofs),
    .vlc_rb_ch       (pif.rb_ch),
    .vlc_rb_ftag     (pif.rb_ftag),
    .vlc_re_valid    (pif.re_valid),
    .vlc_re_ready    (pif.re_ready),
    .vlc_re_ch       (pif.re_ch),
    .vlc_re_ftag     (pif.re_ftag),
    .vlc_re_mby      (pif.re_mby),
    .vlc_re_slot     (pif.re_slot),
    .vlc_re_lead     (pif.re_lead),
    .vlc_re_trail    (pif.re_trail),
    .vlc_re_mbcnt    (pif.re_mbcnt),
    .vlc_re_qp       (pif.re_qp),
    .vlc_re_endqp    (pif.re_endqp),
    .vlc_re_carrier  (pif.re_carrier),
    .vlc_re_flg      (pif.re_flg),
    .vlc_re_seq      (pif.re_seq),
    .vlc_sz_valid    (pif.sz_valid),
    .vlc_sz_bits     (pif.sz_bits),
    .vlc_sz_arg      (pif.sz_arg),
    .vlc_ovf_valid   (pif.ovf_valid),
    .vlc_ovf_ftag    (pif.ovf_ftag),
    .vlc_mw_req_valid(pif.mw_req_valid),
    .vlc_mw_req_ready(pif.mw_req_ready),
    .vlc_mw_req_addr (pif.mw_req_addr),
    .vlc_mw_req_ch   (pif.mw_req_ch),
    .vlc_mw_req_ftag (pif.mw_req_ftag),
    .vlc_mw_dat_valid(pif.mw_dat_valid),
    .vlc_mw_dat_ready(pif.mw_dat_ready),
    .vlc_mw_dat_data (pif.mw_dat_data),
    .vlc_mw_dat_strb (pif.mw_dat_strb),
    .vlc_mw_rsp_valid(pif.mw_rsp_valid),
    .vlc_rd_valid    (pif.rd_valid),
    .vlc_rd_ready    (pif.rd_ready),
    .vlc_rd_ch       (pif.rd_ch),
    .vlc_rd_ftag     (pif.rd_ftag),
    .vlc_rd_mby      (pif.rd_mby),
    .vlc_rd_slot     (pif.rd_slot),
    .vlc_rd_nbits    (pif.rd_nbits),
    .vlc_rd_lead     (pif.rd_lead),
    .vlc_rd_trail    (pif.rd_trail),
    .vlc_rd_qpdv     (pif.rd_qpdv),
    .vlc_rd_qpdp     (pif.rd_qpdp),
    .vlc_rd_pcmn     (pif.rd_pcmn),
    .vlc_rd_qp       (pif.rd_qp),
    .vlc_rd_endqp    (pif.rd_endqp),
    .vlc_rd_flg      (pif.rd_flg),
    .vlc_rd_ovf      (pif.rd_ovf)
  );

  fv_nal_hdr u_hdr (
    .clk            (clk),
    .rst_n          (rst_n),
    .hdr_rq_valid   (pif.hq_valid),
    .hdr_rq_ready   (pif.hq_ready),
    .hdr_rq_kind    (pif.hq_kind),
    .hdr_rq_level   (pif.hq_level),
    .hdr_rq_wm1     (pif.hq_wm1),
    .hdr_rq_hm1     (pif.hq_hm1),
    .hdr_rq_cropw   (pif.hq_cropw),
    .hdr_rq_croph   (pif.hq_croph),
    .hdr_rq_cqpo    (pif.hq_cqpo),
    .hdr_rq_first_mb(pif.hq_first_mb),
    .hdr_rq_ftype   (pif.hq_ftype),
    .hdr_rq_idr     (pif.hq_idr),
    .hdr_rq_fnum    (pif.hq_fnum),
    .hdr_rq_idr_id  (pif.hq_idr_id),
    .hdr_rq_poc     (pif.hq_poc),
    .hdr_rq_qp      (pif.hq_qp),
    .hdr_rq_didc    (pif.hq_didc),
    .hdr_rq_alpha   (pif.hq_alpha),
    .hdr_rq_beta    (pif.hq_beta),
    .hdr_out_valid  (pif.ho_valid),
    .hdr_out_ready  (pif.ho_ready),
    .hdr_out_code   (pif.ho_code),
    .hdr_out_len    (pif.ho_len),
    .hdr_out_first  (pif.ho_first),
    .hdr_out_last   (pif.ho_last)
  );

  // fv_nal_ep output to fv_nal_ring input. The bytes go in as one-byte beats; each NAL unit
  // is one ring slice here, and the slice start arms fv_nal_ep with the ring lane.
  logic         ep_out_valid;
  logic         ep_out_ready;
  logic [127:0] ep_out_data;
  logic [ 15:0] ep_out_strb;
  logic [  4:0] ep_out_nb;
  logic         ep_out_last;
  logic [  3:0] st_lane;

  fv_nal_ep #(
    .DATA_W(128)
  ) u_ep (
    .clk         (clk),
    .rst_n       (rst_n),
    .ep_arm_valid(pif.st_valid && pif.st_ready),
    .ep_arm_lane (st_lane),
    .ep_in_valid (pif.ep_valid),
    .ep_in_ready (pif.ep_ready),
    .ep_in_data  ({pif.ep_byte, 120'd0}),
    .ep_in_nb    (5'd1),
    .ep_in_first (pif.ep_first),
    .ep_in_send  (pif.ep_last),
    .ep_out_valid(ep_out_valid),
    .ep_out_ready(ep_out_ready),
    .ep_out_data (ep_out_data),
    .ep_out_strb (ep_out_strb),
    .ep_out_nb   (ep_out_nb),
    .ep_out_last (ep_out_last)
  );

  fv_nal_ring #(
    .NUM_CH(8),
    .CH_W  (3),
    .FTAG_W(2),
    .DATA_W(128),
    .ADDR_W(40),
    .PTR_W (28)
  ) u_ring (
    .clk             (clk),
    .rst_n           (rst_n),
    .ring_rd_ptr     (pif.ring_rd_ptr),
    .ring_size_wr    (pif.ring_size_wr),
    .ring_st_valid   (pif.st_valid),
    .ring_st_ready   (pif.st_ready),
    .ring_st_ch      (pif.st_ch),
    .ring_st_ftag    (pif.st_ftag),
    .ring_st_base    (pif.st_base),
    .ring_st_size    (pif.st_size),
    .ring_st_lane    (st_lane),
    .ring_in_valid   (ep_out_valid),
    .ring_in_ready   (ep_out_ready),
    .ring_in_data    (ep_out_data),
    .ring_in_strb    (ep_out_strb),
    .ring_in_nb      (ep_out_nb),
    .ring_in_last    (ep_out_last),
    .ring_drop       (1'b0),
    .ring_undo       (1'b0),
    .ring_aw_valid   (pif.bs_aw_valid),
    .ring_aw_ready   (pif.bs_aw_ready),
    .ring_aw_addr    (pif.bs_aw_addr),
    .ring_aw_len     (pif.bs_aw_len),
    .ring_aw_ch      (pif.bs_aw_ch),
    .ring_aw_ftag    (pif.bs_aw_ftag),
    .ring_w_valid    (pif.bs_w_valid),
    .ring_w_ready    (pif.bs_w_ready),
    .ring_w_data     (pif.bs_w_data),
    .ring_w_strb     (pif.bs_w_strb),
    .ring_w_last     (pif.bs_w_last),
    .ring_b_valid    (pif.bs_b_valid),
    .ring_sdn_valid  (pif.sdn_valid),
    .ring_sdn_ready  (pif.sdn_ready),
    .ring_sdn_ch     (pif.sdn_ch),
    .ring_sdn_ftag   (pif.sdn_ftag),
    .ring_sdn_wptr   (pif.sdn_wptr),
    .ring_sdn_drop   (),
    .ring_stall_valid(pif.stall_valid),
    .ring_stall_ch   (pif.stall_ch)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf(
                       "watchdog expired: %0d rows started, %0d reported", drv.started, sb.rows));
  end

  always @(negedge rst_n) if (sb != null) sb.flush();

  initial begin
    fv_ut_report::set_name("fv_vlc_pack");
    sb     = new();
    drv    = new(pif, sb, ROWS);
    mem    = new(pif, sb);
    mon    = new(pif, sb);
    sb.mem = mem;
    // A real falling edge at the start, so the asynchronous reset acts on the random state
    rst_n  = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drv.run();
      drv.run_nal();
      drv.run_hdr();
      mem.run();
      mem.run_ring();
      mon.run();
    join_none
    // Reset in the middle of traffic, asserted between clock edges
    while (drv.started < ROWS / 3) @(posedge clk);
    repeat ($urandom_range(0, 30)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!drv.done()) @(posedge clk);
    for (int i = 0; i < 20000 && sb.done_q.size() != 0; i++) @(posedge clk);
    if (sb.done_q.size() != 0)
      fv_ut_report::fail($sformatf("%0d rows not reported", sb.done_q.size()));
    if (sb.mb_bits_q.size() != 0) fv_ut_report::fail("MB sizes not reported");
    if (sb.ovf_events != sb.exp_ovf_events) begin
      fv_ut_report::fail($sformatf(
                         "%0d overflow events, %0d expected", sb.ovf_events, sb.exp_ovf_events));
    end
    if (sb.rows < ROWS / 2 || sb.ovf_rows == 0) begin
      fv_ut_report::fail($sformatf(
                         "too little checked: %0d rows, %0d overflows", sb.rows, sb.ovf_rows));
    end
    $display($sformatf({"fv_vlc_pack: %0d rows (%0d body bits, %0d overflows), %0d MB sizes, ",
                        "%0d staging writes"}, sb.rows, sb.body_bits, sb.ovf_rows, sb.sizes,
                         mem.writes));
    // NAL path: the last slice is closed, then the rings drain to the readers
    sb.close_slice();
    for (int i = 0; i < 200000 && !sb.nal_idle(); i++) @(posedge clk);
    if (!sb.nal_idle()) begin
      fv_ut_report::fail($sformatf(
                         "NAL path not drained: %0d bytes before fv_nal_ep, %0d slices",
                         sb.nal_in_q.size(),
                         sb.sdn_ch_q.size()
                         ));
    end
    // Every race of the ring: wraps, emulation prevention (also across the ring end), waits
    if (sb.slices_done < ROWS / 8 || mem.wraps < 6 || mem.ep_bytes == 0 || mem.ep_wrap == 0 ||
        sb.stalls == 0 || (sb.hdr_mode && drv.hdr_reqs < ROWS / 2)) begin
      fv_ut_report::fail($sformatf(
                         {
                           "too little checked on the NAL path: %0d slices, %0d wraps, ",
                           "%0d emulation-prevention bytes (%0d at the ring end), ",
                           "%0d stalls"
                         },
                         sb.slices_done,
                         mem.wraps,
                         mem.ep_bytes,
                         mem.ep_wrap,
                         sb.stalls
                         ));
    end
    fv_ut_report::finish($sformatf(
                         {
                           "fv_vlc_pack: NAL path %0d NAL units, %0d slices, %0d bytes ",
                           "(%0d emulation-prevention bytes, %0d at the ring end), ",
                           "%0d ring wraps, %0d bursts, %0d stall events"
                         },
                         sb.nals,
                         sb.slices_done,
                         sb.nal_bytes,
                         mem.ep_bytes,
                         mem.ep_wrap,
                         mem.wraps,
                         mem.bursts,
                         sb.stalls
                         ));
  end
endmodule
