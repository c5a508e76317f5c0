// fv_venc_enc_abort_test: per-channel abort at the top level while another channel codes
// (doc/testplan.rst, abort sequence: fv_venc_enc_abort_multicam). Channel 0 (real-time, so that
// its three-group frames are never preempted; fv_venc_enc_fault_chan, frames handed over one at
// a time) codes six frames of ffmpeg's testsrc2 at 32x192, one-row slices: I, P, I, I, I, P.
// Frame 1 (P) and frame 3 (I) are aborted by CH_ABORT at their first SLICE_DONE: each must end
// with FSTAT ABORTED without FRAME_ERR, with a prefix of its slices published and nothing past
// its RING_END, and no more than two of its three groups' rows (the drain of doc/sched.rst, run
// end: the current group, or the next one for an abort just before a group start); at
// ABORT_DONE CH_ABORT.ABORT, CH_CTRL.EN are 0 and NEED_IDR is 1; the channel then restarts with
// CH_CTRL.EN and an IDR frame, bit-exact with the model. Channel 5 (best-effort) codes 12 frames
// of smptebars with noise at 48x32 throughout and must stay bit-exact; both aborts must fall
// between its doorbell and its last frame's completion. The core cycles from each CH_ABORT
// write to its ABORT_DONE service are printed.
class fv_venc_enc_abort_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int AbortFrames = 6;
  localparam int CleanFrames = 12;
  localparam int AbortH = 192;
  localparam int RowsPerGroup = 4;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;

  fchan_t fc;
  chan_t  cc;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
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

  virtual function int plan();
    int types  [AbortFrames] = '{I, P, I, I, I, P};
    int expects[AbortFrames] = '{Ok, Ab, Ok, Ab, Ok, Ok};
    if (env.cfg.num_ch < 6) begin
      env.fail("the abort test is planned for the multi-camera configuration");
      return -1;
    end
    fc = new(env, sb, prod, cov, 0, 1'b1);
    chans.push_back(fc);
    cc        = add_chan(5, 1'b0);
    cc.desc_n = 16;
    fc.model_setup();
    cc.model_setup();
    for (int i = 0; i < AbortFrames; i++) begin
      if (add(fc, "testsrc2", AbortFrames, i, 32, AbortH, types[i], types[i] == I, expects[i]) != 0)
        return -1;
      if (expects[i] == Ab) fc.add_abort(i);
    end
    for (int i = 0; i < CleanFrames; i++)
    if (add(
        cc, "smptebars", CleanFrames, i, 48, 32, i == 0 ? I : P, i == 0, Ok, "noise=alls=20:allf=t"
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    if (fc.n_p_inter == 0 || cc.n_p_inter == 0) env.fail("plan: P frames without inter MBs");
  endfunction

  virtual function void check_end();
    int rows = AbortH / 16;
    int n_ab = 0;
    foreach (fc.exp_code[k]) begin
      fv_env_pkg::fv_env_desc        d;
      bit                     [31:0] s3;
      if (fc.exp_code[k] != Ab) continue;
      n_ab++;
      d = fc.descs[k];
      s3 = chan_t::word_at(env.mem.store, prod.desc_addr(fc.ch, fc.desc_idx[k]) +
                           addr_t'(fv_env_pkg::FV_DSC_STAT3_OFS));
      $display("%s: channel %0d frame %0d aborted after %0d of %0d slices", name, fc.ch, k,
               s3[15:0], rows);
      if (int'(s3[15:0]) > 2 * RowsPerGroup)
        env.fail($sformatf(
                 "frame %0d: %0d slices published after an abort at the first one; %s %0d",
                 k,
                 s3[15:0],
                 "the drain allows at most",
                 2 * RowsPerGroup
                 ));
      if (d.ftype != I && d.ftype != P) env.fail("aborted frame of an unplanned type");
    end
    foreach (fc.drain_cycles[k])
    $display(
      "%s: abort %0d: ABORT_DONE serviced %0d core cycles after the CH_ABORT write",
      name,
      k,
      fc.drain_cycles[k]
    );
    if (fc.n_abort_done != n_ab || fc.drain_cycles.size() != n_ab)
      env.fail($sformatf(
               "%0d ABORT_DONE serviced, %0d drains measured, %0d aborts planned",
               fc.n_abort_done,
               fc.drain_cycles.size(),
               n_ab
               ));
    if (fc.n_frame_err != 0)
      env.fail($sformatf("%0d FRAME_ERR for aborted frames", fc.n_frame_err));
    foreach (fc.fault_cycle[k]) begin
      if (cc.done_cycle.size() == 0 || fc.fault_cycle[k] <= cc.doorbell_cycle ||
          fc.fault_cycle[k] >= cc.done_cycle[$])
        env.fail(
          $sformatf(
          "abort %0d at core cycle %0d, outside channel %0d's run", k, fc.fault_cycle[k], cc.ch));
    end
  endfunction

endclass
