// fv_venc_enc_bus_error_test: SLVERR and DECERR on one channel's reads and writes while another
// channel codes (doc/testplan.rst, the read-error race: fv_venc_enc_bus_error_multicam). Channel 0
// (best-effort, fv_venc_enc_fault_chan, frames handed over one at a time) codes 15 frames of
// ffmpeg's testsrc2 at 48x32, one-row slices; eight of them get an error window over one buffer
// of the frame: the source (SRC, SLVERR), the L0 luma (FILL, DECERR), the L0 chroma (CFETCH,
// SLVERR), the colocated output (COLW, DECERR), the reconstruction (RECW, SLVERR), the row
// staging written (STGW, DECERR) and read (STGR, SLVERR) and the bitstream ring (BSW, DECERR).
// Each must end with FSTAT BUS_ERROR, its client, response and direction, an error address of a
// failing burst and the same capture in CH_ERR_*; only a prefix of its slices may be published,
// nothing past its RING_END. The P frame after the first error ends with NEED_IDR, and each
// channel recovers at its next IDR frame: the later frames are bit-exact with the model. The
// last channel (real-time) codes 15 frames of smptebars with noise at 48x32 throughout and must
// stay bit-exact; every error must fall between its doorbell and its last frame's completion.
// Colocated reads (COLR) belong to B frames and are not injected here.
class fv_venc_enc_bus_error_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int FaultFrames = 15;
  localparam int CleanFrames = 15;
  localparam int W = 48;
  localparam int H = 32;
  localparam bit [1:0] Slv = 2'd2;
  localparam bit [1:0] Dec = 2'd3;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Be = fv_regs_pkg::FV_FSTAT_BUS_ERROR;
  localparam int Ni = fv_regs_pkg::FV_FSTAT_NEED_IDR;

  fchan_t fc;
  chan_t  cc;
  int     n_planned;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    // The error addresses are looked up among the bursts of each faulty frame
    env.mem.monitor.record = 1'b1;
    n_planned              = 0;
  endfunction

  function int add(chan_t c, string src, int frames, int i, int w, int h, int ftype, bit idr,
                   int outcome, string filters = "");
    fv_env_pkg::fv_env_frame  f = lavfi_frame(src, w, h, frames, i, filters);
    fv_env_pkg::fv_env_layout lay;
    if (f == null) return -1;
    lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
    return c.add_frame(
      f, lay, ftype, idr, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, -1, outcome
    );
  endfunction

  function void fault(int k, int client, bit [1:0] resp, bit write, addr_t lo, addr_t hi);
    fc.add_bus_error(k, client, resp, write, lo, hi);
    n_planned++;
  endfunction

  virtual function int plan();
    int types[FaultFrames] = '{I, P, P, I, P, I, P, I, I, I, I, I, I, P, P};
    int expects[FaultFrames] = '{Ok, Be, Ni, Ok, Be, Ok, Be, Be, Be, Be, Be, Be, Ok, Ok, Ok};
    int mbs = (W / 16) * (H / 16);
    addr_t stg;
    addr_t stg_end;
    addr_t ring;
    if (env.cfg.num_ch < 3) begin
      env.fail("the bus-error test is planned for the multi-camera configuration");
      return -1;
    end
    fc = new(env, sb, prod, cov, 0, 1'b0);
    chans.push_back(fc);
    cc           = add_chan(int'(env.cfg.num_ch) - 1, 1'b1);
    fc.desc_n    = 16;
    cc.desc_n    = 16;
    fc.slot_size = chan_t::slot_bytes(W / 16);
    fc.model_setup();
    cc.model_setup();
    for (int i = 0; i < FaultFrames; i++)
    if (add(fc, "testsrc2", FaultFrames, i, W, H, types[i], types[i] == I, expects[i]) != 0)
      return -1;
    for (int i = 0; i < CleanFrames; i++)
    if (add(
        cc, "smptebars", CleanFrames, i, W, H, i == 0 ? I : P, i == 0, Ok, "noise=alls=20:allf=t"
      ) != 0)
      return -1;
    stg     = fc.region + chan_t::OfsStg;
    stg_end = stg + addr_t'(fc.slot_cnt * fc.slot_size) - 1;
    ring    = fc.region + chan_t::OfsRing;
    fault(1, int'(fv_env_pkg::FV_CLI_SRC), Slv, 1'b0, fc.src_base(1), fc.src_base(1
          ) + chan_t::SrcSpan - 1);
    fault(4, int'(fv_env_pkg::FV_CLI_FILL), Dec, 1'b0, fc.descs[4].l0_y,
          fc.descs[4].l0_y + addr_t'(256 * mbs) - 1);
    fault(6, int'(fv_env_pkg::FV_CLI_CFETCH), Slv, 1'b0, fc.descs[6].l0_c,
          fc.descs[6].l0_c + addr_t'(128 * mbs) - 1);
    fault(7, int'(fv_env_pkg::FV_CLI_COLW), Dec, 1'b1, fc.descs[7].rec_col,
          fc.descs[7].rec_col + chan_t::ColSpan - 1);
    fault(8, int'(fv_env_pkg::FV_CLI_RECW), Slv, 1'b1, fc.descs[8].rec_y,
          fc.descs[8].rec_y + addr_t'(256 * mbs) - 1);
    fault(9, int'(fv_env_pkg::FV_CLI_STGW), Dec, 1'b1, stg, stg_end);
    fault(10, int'(fv_env_pkg::FV_CLI_STGR), Slv, 1'b0, stg, stg_end);
    fault(11, int'(fv_env_pkg::FV_CLI_BSW), Dec, 1'b1, ring, ring + addr_t'(fc.bs_size) - 1);
    return 0;
  endfunction

  virtual function void check_plan();
    // The faulty channel's P frames may be all P_Skip (testsrc2 at 48x32): their reference
    // reads (FILL, CFETCH) happen for skipped MBs too
    if (cc.n_p_inter == 0) env.fail("plan: the clean channel's P frames hold no inter MB");
  endfunction

  virtual function void check_end();
    $display(
      "%s: %0d of %0d planned bus errors checked; channel %0d ran from core cycle %0d to %0d",
      name, fc.n_bus_err_checked, n_planned, cc.ch, cc.doorbell_cycle,
      cc.done_cycle.size() > 0 ? cc.done_cycle[$] : -1);
    if (fc.n_bus_err_checked != n_planned)
      env.fail($sformatf("%0d of %0d bus errors checked", fc.n_bus_err_checked, n_planned));
    if (fc.n_frame_err == 0) env.fail("no FRAME_ERR interrupt");
    // The race: each error while the other channel is coding
    foreach (fc.fault_cycle[k]) begin
      if (cc.done_cycle.size() == 0 || fc.fault_cycle[k] <= cc.doorbell_cycle ||
          fc.fault_cycle[k] >= cc.done_cycle[$])
        env.fail(
          $sformatf(
          "error %0d seen at core cycle %0d, outside channel %0d's run", k, fc.fault_cycle[k], cc.ch
          ));
    end
  endfunction

endclass
