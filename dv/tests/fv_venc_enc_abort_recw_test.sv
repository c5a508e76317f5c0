// fv_venc_enc_abort_recw_test: an abort while a channel's reconstruction writes are in flight,
// so that the locally completed writes of the aborted frame queue behind an AXI write in the
// RECW client's response order queue (doc/testplan.rst, abort sequence:
// fv_venc_enc_abort_recw_sensor; doc/mem.rst, write responses and buffer sizes). Sensor-node,
// two channels, 32x48 frames, one-row slices, fixed QP, the memory model's random read and
// write latency (0 to 300 AXI cycles). Channel 0 (best-effort) codes six frames of ffmpeg's
// testsrc2 (I then P) and must stay bit-exact with the model and ffmpeg. Channel 1
// (best-effort, fv_venc_enc_fault_chan, frames handed over one at a time) codes smptebars with
// noise: I, P, I, P. From the doorbell of its frame 1 (P) until its ABORT_DONE the write latency
// is 3,000 to 4,000 AXI cycles (+fv_recw_lat_min=, +fv_recw_lat_max=), so that a write burst
// waits for its response while the frame's later bursts are produced; the test watches the AXI
// write address channel and writes CH_ABORT when the frame's first reconstruction burst (ID
// FV_CLI_RECW, inside the frame's REC buffers) is issued: the frame's later RECW bursts then
// complete locally behind it. Frame 1 must end ABORTED without FRAME_ERR, ABORT_DONE must
// follow, and after CH_CTRL.EN the channel's IDR and P frames must be bit-exact. A probe on
// dbf's RECW client port (request handshakes minus write responses, both channels) counts the
// requests issued with more than CFG_MAX_WR_OUT writes outstanding and the peak; the count is
// printed and the test fails when it is 0 (the case was not reached).
class fv_venc_enc_abort_recw_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int FrameW = 32;
  localparam int FrameH = 48;
  localparam int CleanFrames = 6;
  localparam int AbortFrames = 4;
  localparam int AbortAt = 1;  // channel 1's frame aborted
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;

  chan_t  c0;
  fchan_t c1;
  // RECW probe: writes outstanding at dbf's client port, requests issued above MAX_WR_OUT
  int     recw_out;
  int     recw_peak;
  int     n_recw_over;
  bit     abort_written;
  longint abort_core_cycle;
  int     slow_lat_min;  // write latency in AXI cycles from frame AbortAt's doorbell to ABORT_DONE
  int     slow_lat_max;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    cycles_per_mb    = 10000;
    recw_out         = 0;
    recw_peak        = 0;
    n_recw_over      = 0;
    abort_written    = 1'b0;
    abort_core_cycle = 0;
    slow_lat_min     = 3000;
    slow_lat_max     = 4000;
    void'($value$plusargs("fv_recw_lat_min=%d", slow_lat_min));
    void'($value$plusargs("fv_recw_lat_max=%d", slow_lat_max));
  endfunction

  // Probe of dbf's RECW client port (tb_fv_venc_top): req, a request handshake; rsp, a write
  // response event, in the same core cycle.
  virtual function void recw_event(bit req, bit rsp);
    recw_out = recw_out + int'(req) - int'(rsp);
    if (recw_out > recw_peak) recw_peak = recw_out;
    if (req && recw_out > MAX_WR_OUT) n_recw_over++;
  endfunction

  function int add(chan_t c, string src, int frames, int i, int ftype, int outcome,
                   string filters = "");
    fv_env_pkg::fv_env_frame  f = lavfi_frame(src, FrameW, FrameH, frames, i, filters);
    fv_env_pkg::fv_env_layout lay;
    if (f == null) return -1;
    lay = new(1'b1, FrameW, FrameH, FrameW, FrameW, 0, 0, FrameW, FrameH, c.src_base(i));
    return c.add_frame(
      f, lay, ftype, ftype == I, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, -1, outcome
    );
  endfunction

  virtual function int plan();
    int types  [AbortFrames] = '{I, P, I, P};
    int expects[AbortFrames] = '{Ok, Ab, Ok, Ok};
    if (env.cfg.num_ch != 2) begin
      env.fail("the RECW abort test is planned for the sensor-node configuration");
      return -1;
    end
    env.mem_cfg.rd_lat_min = 0;
    env.mem_cfg.rd_lat_max = 300;
    env.mem_cfg.wr_lat_min = 0;
    env.mem_cfg.wr_lat_max = 300;
    c0                     = add_chan(0, 1'b0);
    c1                     = new(env, sb, prod, cov, 1, 1'b0);
    chans.push_back(c1);
    c0.model_setup();
    c1.model_setup();
    for (int i = 0; i < CleanFrames; i++)
    if (add(c0, "testsrc2", CleanFrames, i, i == 0 ? I : P, Ok) != 0) return -1;
    for (int i = 0; i < AbortFrames; i++)
    if (add(c1, "smptebars", AbortFrames, i, types[i], expects[i], "noise=alls=20:allf=t") != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    if (c0.n_p_inter == 0 || c1.n_p_inter == 0) env.fail("plan: P frames without inter MBs");
  endfunction

  // CH_ABORT of channel 1 at the first RECW burst of its frame AbortAt on AXI, with the long
  // write latency from the frame's doorbell to its ABORT_DONE.
  virtual task automatic background();
    fv_env_pkg::fv_env_desc d = c1.descs[AbortAt];
    addr_t                  lo = d.rec_y;
    addr_t                  hi = d.rec_y + chan_t::RecSpan;
    wait ((c1.n_sub == AbortAt + 1 && c1.n_done == AbortAt) || done || expired);
    env.mem_cfg.wr_lat_min = slow_lat_min;
    env.mem_cfg.wr_lat_max = slow_lat_max;
    while (!done && !expired) begin
      bit recw;
      @(posedge env.axi_vif.aclk);
      recw = int'(env.axi_vif.awid) == int'(fv_env_pkg::FV_CLI_RECW);
      if (env.axi_vif.awvalid && env.axi_vif.awready && recw &&
          addr_t'(env.axi_vif.awaddr) >= lo && addr_t'(env.axi_vif.awaddr) < hi)
        break;
    end
    if (done || expired) return;
    abort_core_cycle = env.vif.core_cycle;
    c1.abort_cycle   = abort_core_cycle;
    c1.fault_cycle.push_back(abort_core_cycle);
    c1.abort_wait  = 1'b1;
    c1.enable_next = 1'b1;
    env.wr_ok(c1.ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort with RECW in flight");
    abort_written = 1'b1;
    $display("%t %s: CH_ABORT of channel 1 frame %0d at core cycle %0d, written by core cycle %0d",
             $time, name, AbortAt, abort_core_cycle, env.vif.core_cycle);
    wait (c1.n_abort_done != 0 || done || expired);
    env.mem_cfg.wr_lat_min = 0;
    env.mem_cfg.wr_lat_max = 300;
  endtask

  virtual function void check_end();
    $display("%s: %0d RECW requests issued with more than CFG_MAX_WR_OUT = %0d writes %s %0d",
             name, n_recw_over, MAX_WR_OUT, "outstanding at dbf's client port; peak", recw_peak);
    foreach (c1.drain_cycles[k])
    $display(
      "%s: ABORT_DONE serviced %0d core cycles after the CH_ABORT write", name, c1.drain_cycles[k]
    );
    if (!abort_written) env.fail("CH_ABORT was not written");
    if (n_recw_over == 0)
      env.fail($sformatf(
               "no RECW request with more than %0d writes outstanding: the case was not reached",
               MAX_WR_OUT
               ));
    if (c1.n_abort_done != 1 || c1.drain_cycles.size() != 1)
      env.fail($sformatf(
               "%0d ABORT_DONE serviced, %0d drains measured, one abort planned",
               c1.n_abort_done,
               c1.drain_cycles.size()
               ));
    if (c1.n_frame_err != 0) env.fail($sformatf("%0d FRAME_ERR on channel 1", c1.n_frame_err));
    if (recw_out != 0)
      env.fail($sformatf("%0d RECW writes without a response at the end", recw_out));
  endfunction

endclass
