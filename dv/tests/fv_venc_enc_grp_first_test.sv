// fv_venc_enc_grp_first_test: group-start events running ahead of the MB commands at sensor-node
// (rows coded in turn, one event per row; doc/sched.rst, MB sequencer; doc/interfaces.rst,
// group-start event). Channel 0 (best-effort) codes frames of ffmpeg's testsrc2 at 16x80, one MB
// per row, so that a row's only MB may still wait in the sequencer's header register for room in
// the MB command FIFOs while the next row's event has already been sent; channel 1 (real-time)
// codes frames of smptebars at 32x48. Both have one-row slices, an IDR frame then P frames, and
// their doorbells are rung back to back, one frame each, in the order BE I, RT I, BE P, RT P and
// so on; seven frames each, reads answered 30 to 80 AXI cycles after their AR handshake (so that
// rfc's event queue and the MB command FIFOs fill; +grp_first_frames=, +grp_first_lat_min= and
// +grp_first_lat_max= change them). The bound checker's sch_grp_first rule (every segment's
// first MB pushed only after its own segment's event was taken by rfc) must hold; every stream,
// status area and reconstruction is checked against the model and ffmpeg as in the other
// encoding tests.
class fv_venc_enc_grp_first_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  int    frames;
  int    lat_min;
  int    lat_max;
  chan_t be;
  chan_t rt;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("grp_first_frames=%d", frames)) frames = 7;
    if (!$value$plusargs("grp_first_lat_min=%d", lat_min)) lat_min = 30;
    if (!$value$plusargs("grp_first_lat_max=%d", lat_max)) lat_max = 80;
  endfunction

  virtual function int plan();
    if (env.cfg.num_ch < 2) begin
      env.fail("the test needs two channels");
      return -1;
    end
    if (frames < 2 || frames > 7 || lat_min < 1 || lat_max < lat_min) begin
      env.fail("plan: frames 2 to 7 and 1 <= read latency minimum <= maximum");
      return -1;
    end
    env.mem_cfg.rd_lat_min = lat_min;
    env.mem_cfg.rd_lat_max = lat_max;
    be                     = add_chan(0, 1'b0);
    be.hold_doorbell       = 1'b1;
    rt                     = add_chan(1, 1'b1);
    rt.hold_doorbell       = 1'b1;
    be.model_setup();
    rt.model_setup();
    if (add_ipp(
        be, "testsrc2", frames, 1'b1, 16, 80, 16, 16, 0, 0, 16, 80, fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    if (add_ipp(
        rt, "smptebars", frames, 1'b1, 32, 48, 32, 32, 0, 0, 32, 48, fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    if (be.n_p_inter == 0 || rt.n_p_inter == 0) env.fail("plan: P frames without inter MBs");
  endfunction

  // Doorbells back to back, one frame each, alternating channels.
  virtual task automatic background();
    for (int i = 0; i < frames; i++) begin
      be.ring_next();
      rt.ring_next();
    end
  endtask

  virtual function void check_end();
    if (be.n_done != frames || rt.n_done != frames)
      env.fail($sformatf("%0d and %0d of %0d frames completed", be.n_done, rt.n_done, frames));
  endfunction

endclass
