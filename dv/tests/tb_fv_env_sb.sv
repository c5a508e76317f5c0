// tb_fv_env_sb: self-test of the environment's scoreboard, coverage and producer driven by the
// reference model alone (no RTL): each channel's frames come from ffmpeg's lavfi generators or
// the moving textures, are placed in the memory model (NV12 or I420, stride, crop) and coded by
// the model; the model's stream is written into the channel's bitstream ring the way
// doc/formats.rst says the encoder writes it (fv_env_ring_emu: bursts within 256-byte blocks,
// wrap at the ring end, WR_PTR per slice; the ring start is chosen so that a wrap falls inside
// an emulation prevention sequence, a start code or at a slice end), the reconstruction as tiles
// and the status area (fv_env_rec_emu); the scoreboard checks all of it and ffmpeg decodes the
// ring's bytes. Plusargs: +test_name=NAME +work=DIR (build folder) +scenario=self|cover
// +config=multicam|sensor (the model's configuration; cover needs multicam's eight channels)
// +break=none|byte|recon|wrap|wrptr. Without a fault the test passes only when the scoreboard
// reports nothing; with one, only when it reports that fault: one byte mismatch and no other
// kind but ffmpeg for byte; one reconstruction mismatch, one ffmpeg mismatch and nothing else for
// recon; pointer mismatches for wrap (the writer wraps 256 bytes past the ring end) and wrptr
// (the first published WR_PTR is one byte past the slice end).
module tb_fv_env_sb;
  import fvm_dpi_pkg::*;
  import fv_env_pkg::*;
  import fv_env_test_pkg::*;

  localparam int WatchdogCycles = 100000;
  localparam int DescEntries = 16;
  localparam int MaxCh = 8;
  // Memory plan (byte addresses): per channel ChSpan apart; per frame of a channel, source planes
  // SrcSpan apart, reconstruction RecSpan apart (chroma RecCOfs after luma), colocated data
  // ColSpan apart; rings RingSpan apart. Frames up to 128 x 128 with a luma pitch up to 256.
  localparam fv_env_addr_t ChSpan = 64'h100_0000;
  localparam fv_env_addr_t SrcSpan = 64'h1_0000;
  localparam fv_env_addr_t RecSpan = 64'h1_0000;
  localparam fv_env_addr_t RecCOfs = 64'h8000;
  localparam fv_env_addr_t ColSpan = 64'h1000;
  localparam fv_env_addr_t RingSpan = 64'h1_0000;

  logic  clk;
  string test_name;
  string work;
  string brk;
  string scenario;
  string config_name;
  int    errors = 0;
  // Consistency errors of the ring phase: failures without a fault, expected consequences of one.
  int    ring_errors = 0;
  int    cycles;

  initial begin
    clk    = 1'b0;
    cycles = 0;
    forever #1 clk = ~clk;
  end

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: no result after %0d cycles", WatchdogCycles);
    $display("TEST FAILED %s", test_name);
    $fatal(1);
  end

  always @(posedge clk) cycles <= cycles + 1;

  // Channel set-up of a scenario.
  typedef struct {
    string src;  // "testsrc2", "mandelbrot", "smptebars": lavfi; "tex": moving texture
    string filters;  // lavfi filter chain or ""
    fv_env_motion_e motion;
    int unsigned seed;
    int dx;
    int dy;
    int zoom;
    int w;
    int h;
    bit nv12;
    int y_stride;
    int c_stride;
    int cx;
    int cy;
    int cw;
    int chh;
    int ring;
    int wrap_at;  // FV_ENV_WRAP_* the ring start is chosen for
    int qp_low;  // QP_OVR QP of the I frame when non-negative
  } chan_t;

  chan_t                       chans     [    $];
  int                          frames;
  fv_axi_pkg::fv_axi_mem_store store;
  fv_env_cov                   cov;
  fv_env_producer              prod;
  fv_env_scoreboard            sb;
  fv_env_rec_emu               rec;
  string                       lavfi     [MaxCh];
  // Per channel, frames in coding order: descriptors, ring indices, slice lengths and bytes.
  fv_env_desc                  fr_desc   [MaxCh] [$];
  int                          fr_idx    [MaxCh] [$];
  int                          fr_nslices[MaxCh] [$];
  int                          sl_len    [MaxCh] [$];
  byte unsigned                ch_bytes  [MaxCh] [$];

  function automatic chan_t mk(string src, fv_env_motion_e motion, int unsigned seed, int w, int h,
                               bit nv12, int ys, int cs, int cx, int cy, int cw, int chh, int ring,
                               int wrap_at);
    chan_t c;
    c.src      = src;
    c.filters  = "";
    c.motion   = motion;
    c.seed     = seed;
    c.dx       = 0;
    c.dy       = 0;
    c.zoom     = 0;
    c.w        = w;
    c.h        = h;
    c.nv12     = nv12;
    c.y_stride = ys;
    c.c_stride = cs;
    c.cx       = cx;
    c.cy       = cy;
    c.cw       = cw;
    c.chh      = chh;
    c.ring     = ring;
    c.wrap_at  = wrap_at;
    c.qp_low   = -1;
    return c;
  endfunction

  function automatic void setup_scenario();
    chan_t c;
    // Noise with black areas, the I frame at QP 0: I_PCM MBs whose zero samples need emulation
    // prevention.
    c = mk("testsrc2", FV_TEX_PAN, 0, 64, 48, 1, 80, 80, 0, 0, 64, 48, 2048, FV_ENV_WRAP_EP);
    c.filters = "noise=alls=60:allf=t,lutyuv=y=if(lt(val\\,100)\\,0\\,val)";
    c.qp_low = 0;
    chans.push_back(c);
    c =
      mk("tex", FV_TEX_CONVEYOR, 7, 80, 48, 0, 96, 48, 4, 2, 72, 40, 2048, FV_ENV_WRAP_START_CODE);
    c.dx = 80;
    chans.push_back(c);
    frames = 5;
    if (scenario != "cover") return;
    // Low QPs on the noise of channel 0 make slices of up to about 5 KB: larger rings.
    chans[0].ring = 8192;
    chans[1].ring = 8192;
    c = mk("tex", FV_TEX_PAN, 3, 64, 48, 1, 64, 64, 0, 0, 64, 48, 4096, FV_ENV_WRAP_SLICE_END);
    c.dx = 28;
    c.dy = 12;
    chans.push_back(c);
    c = mk("smptebars", FV_TEX_PAN, 0, 64, 48, 0, 64, 32, 0, 0, 64, 48, 8192, FV_ENV_WRAP_PLAIN);
    c.filters = "noise=alls=100:allf=t";
    c.qp_low = 0;
    chans.push_back(c);
    c      = mk("tex", FV_TEX_ZOOM, 5, 64, 48, 1, 96, 96, 0, 0, 64, 48, 4096, FV_ENV_WRAP_PLAIN);
    c.zoom = 12;
    chans.push_back(c);
    // Content moving right and down: centers clamped on the left and top frame bounds.
    c    = mk("tex", FV_TEX_PAN, 9, 64, 64, 0, 64, 32, 0, 8, 64, 40, 4096, FV_ENV_WRAP_PLAIN);
    c.dx = -28;
    c.dy = -12;
    chans.push_back(c);
    // Content moving down by 24 pixels a frame (P vectors of -48) over two groups: predictors
    // past the top limit of the belt (belt top from the first group's average) in the second.
    c = mk("tex", FV_TEX_VERTICAL, 11, 64, 128, 1, 64, 64, 0, 0, 64, 128, 16384, FV_ENV_WRAP_PLAIN);
    c.dy = -24;
    chans.push_back(c);
    // Content moving right by 24 pixels a frame (P vectors of -48): predictors past the belt's
    // horizontal limit of +-40 pixels on the left.
    c    = mk("tex", FV_TEX_PAN, 13, 128, 64, 0, 128, 64, 0, 0, 128, 64, 16384, FV_ENV_WRAP_PLAIN);
    c.dx = -24;
    chans.push_back(c);
    frames = 9;
  endfunction

  // Display index and type of coding position i: I0 P2 B1 P4 B3 ...
  function automatic int display_of(int i);
    if (i == 0) return 0;
    return (i % 2 == 1) ? i + 1 : i - 1;
  endfunction

  function automatic int type_of(int i);
    if (i == 0) return FV_DSC_TYPE_I;
    return (i % 2 == 1) ? FV_DSC_TYPE_P : FV_DSC_TYPE_B;
  endfunction

  function automatic fv_env_frame source(int ch, int display);
    chan_t c = chans[ch];
    if (c.src == "tex") begin
      fv_env_texture t = new(c.seed, c.motion, c.dx, c.dy, c.zoom);
      return t.frame(display, c.w, c.h);
    end
    if (lavfi[ch] == "") lavfi[ch] = prod.lavfi_file(c.src, c.w, c.h, frames, c.filters);
    if (lavfi[ch] == "") return null;
    return prod.file_frame(lavfi[ch], c.w, c.h, display);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endfunction

  // Codes frame i (coding order) of channel ch with the model and records what the encoder would
  // write; the scoreboard and the coverage take the model's results.
  function automatic void code_frame(int ch, int i);
    chan_t        c = chans[ch];
    fv_env_frame  f;
    fv_env_layout lay;
    fv_env_desc   d;
    string        why;
    int           rc;
    int           n;
    int           ns;
    int           eff_h;
    fv_env_addr_t chb;
    chb = fv_env_addr_t'(ch) * ChSpan;
    f   = source(ch, display_of(i));
    if (f == null) begin
      fail($sformatf("channel %0d: no source frame %0d", ch, display_of(i)));
      return;
    end
    lay = new(
      c.nv12,
      c.w,
      c.h,
      c.y_stride,
      c.c_stride,
      c.cx,
      c.cy,
      c.cw,
      c.chh,
      64'h1000_0000 + chb + fv_env_addr_t'(i) * SrcSpan
    );
    why = lay.check(4096, 2304);
    if (why != "") fail($sformatf("channel %0d frame %0d: layout: %s", ch, i, why));
    if (lay.footprint() > SrcSpan || 256 * lay.w_mb() * lay.h_mb() > int'(RecCOfs) ||
        16 * lay.w_mb() * lay.h_mb() > int'(ColSpan) || c.ring > int'(RingSpan))
      fail($sformatf("channel %0d: frame or ring too large for the memory plan", ch));
    prod.place(f, lay);
    if (prod.load_model(ch, lay) != 0) fail($sformatf("channel %0d: model source load", ch));
    d            = new();
    d.ftype      = type_of(i);
    d.idr        = i == 0;
    d.sps_pps    = i == 0;
    d.poc        = 2 * display_of(i);
    d.idr_pic_id = ch;
    d.slice_h    = (i + ch) % 4;
    d.dbf_idc    = (i + ch) % 3;
    d.alpha      = d.dbf_idc == 1 ? 0 : ((i * 5 + ch) % 13) - 6;
    d.beta       = d.dbf_idc == 1 ? 0 : 6 - ((i * 7 + ch) % 13);
    if (scenario == "cover" && i % 2 == 1) begin
      d.qp_ovr = 1'b1;
      d.qp     = (i * 11 + ch * 7) % 52;
    end
    if (i == 0 && c.qp_low >= 0) begin
      d.qp_ovr = 1'b1;
      d.qp     = c.qp_low;
    end
    d.set_source(lay);
    d.rec_y   = 64'h2000_0000 + chb + fv_env_addr_t'(i) * RecSpan;
    d.rec_c   = d.rec_y + RecCOfs;
    d.rec_col = 64'h2800_0000 + chb + fv_env_addr_t'(i) * ColSpan;
    // References: the last two reference frames (I and P) in coding order.
    for (int k = i - 1; k >= 0; k--) begin
      if (type_of(k) == FV_DSC_TYPE_B) continue;
      if (d.ftype == FV_DSC_TYPE_P || display_of(k) < display_of(i)) begin
        if (d.l0_y == 0) begin
          d.l0_y   = fr_desc[ch][k].rec_y;
          d.l0_c   = fr_desc[ch][k].rec_c;
          d.l0_col = fr_desc[ch][k].rec_col;
        end
      end else if (d.l1_y == 0) begin
        d.l1_y   = fr_desc[ch][k].rec_y;
        d.l1_c   = fr_desc[ch][k].rec_c;
        d.l1_col = fr_desc[ch][k].rec_col;
      end
    end
    rc = d.model_encode(ch, 1'b1, FV_DSC_SLICE_GROUP);
    if (rc != 0) begin
      fail($sformatf("channel %0d frame %0d: model: %s", ch, i, fvm_dpi_error()));
      return;
    end
    eff_h = d.slice_h == FV_DSC_SLICE_DEFAULT ? FV_DSC_SLICE_GROUP : d.slice_h;
    sb.expect_frame(ch, d);
    cov.sample_frame(ch, d.ftype, eff_h);
    n  = fvm_dpi_stream_size(ch);
    ns = fvm_dpi_slices(ch);
    for (int k = 0; k < n; k++) begin
      byte unsigned b = fv_env_u8_t'(fvm_dpi_stream_byte(ch, k));
      // Fault: one byte of the copy written to the ring differs (channel 0, frame 1, middle).
      if (brk == "byte" && ch == 0 && i == 1 && k == n / 2) b = b ^ 8'h10;
      ch_bytes[ch].push_back(b);
    end
    for (int k = 0; k < ns; k++) sl_len[ch].push_back(fvm_dpi_slice(ch, k, FVM_SLC_LEN));
    rec.flip_x = (brk == "recon" && ch == 0 && i == 2) ? 21 : -1;
    rec.flip_y = 13;
    rec.write_recon(ch, d.rec_y, d.rec_c, d.w_mb(), d.h_mb());
    fr_desc[ch].push_back(d);
    fr_idx[ch].push_back(prod.push_desc(ch, d, 0));
    fr_nslices[ch].push_back(ns);
  endfunction

  // Ring start offset that puts the wrap where the channel's set-up asks for.
  function automatic int ring_start(int ch);
    int           s = chans[ch].ring;
    int           pos;
    byte unsigned q                  [$];
    q = ch_bytes[ch];
    case (chans[ch].wrap_at)
      FV_ENV_WRAP_EP: begin
        for (int e = 2; e < q.size() && e < s; e++) begin
          if (q[e-2] == 0 && q[e-1] == 0 && q[e] == 3) return (s - e) % s;
        end
      end
      FV_ENV_WRAP_START_CODE: begin
        for (int k = 1; k + 3 < q.size() && k + 2 < s; k++) begin
          if (q[k] == 0 && q[k+1] == 0 && q[k+2] == 0 && q[k+3] == 1) return (s - k - 2) % s;
        end
      end
      FV_ENV_WRAP_SLICE_END: begin
        pos = 0;
        for (int k = 0; k < sl_len[ch].size(); k++) begin
          pos += sl_len[ch][k];
          if (k >= 1 && pos < s) return (s - pos) % s;
        end
      end
      default: return s - 100;
    endcase
    $display("NOTE channel %0d: no stream position for wrap kind %0d; ring starts at 0", ch,
             chans[ch].wrap_at);
    return 0;
  endfunction

  // Writes every frame of channel ch into its ring slice by slice, publishing and checking each
  // slice, then writes and checks each frame's end.
  task automatic run_ring(int ch);
    fv_env_ring_emu emu;
    int             start;
    int             sl;
    int             pos;
    fv_env_addr_t   base;
    base  = 64'h4000_0000 + fv_env_addr_t'(ch) * RingSpan;
    start = ring_start(ch);
    sb.set_ring(ch, base, chans[ch].ring, start);
    emu = new(store, base, chans[ch].ring, start);
    if (brk == "wrap" && ch == 0) emu.wrap_size = chans[ch].ring + 256;
    if (brk == "wrptr" && ch == 0) emu.ptr_skew = 1;
    sl  = 0;
    pos = 0;
    for (int i = 0; i < fr_desc[ch].size(); i++) begin
      int fbytes = 0;
      for (int k = 0; k < fr_nslices[ch][i]; k++) begin
        byte unsigned b[$];
        for (int j = 0; j < sl_len[ch][sl]; j++) b.push_back(ch_bytes[ch][pos+j]);
        pos += sl_len[ch][sl];
        fbytes += sl_len[ch][sl];
        sl++;
        if (emu.write_slice(b, sb.chan(ch).rd_ptr) != 0) begin
          ring_errors++;
          $display("channel %0d: slice of %0d bytes does not fit the ring", ch, b.size());
        end
        void'(sb.publish(ch, emu.publish()));
        @(posedge clk);
      end
      rec.write_status(prod.desc_addr(ch, fr_idx[ch][i]), fbytes, fr_nslices[ch][i], fr_idx[ch][i],
                       emu.w, cycles, cycles);
      sb.check_frame(ch, fr_desc[ch][i], prod.desc_addr(ch, fr_idx[ch][i]), fr_idx[ch][i]);
    end
    $display("channel %0d: ring of %0d bytes from offset %0d: %0d bursts, %0d wraps", ch,
             chans[ch].ring, start, emu.n_bursts, emu.n_wraps);
  endtask

  initial begin
    bit pass;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fv_env_sb_self";
    if (!$value$plusargs("work=%s", work)) work = ".";
    if (!$value$plusargs("break=%s", brk)) brk = "none";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "self";
    if (!$value$plusargs("config=%s", config_name)) config_name = "multicam";
    store = new();
    cov   = new();
    prod  = new(store, null, work);
    sb    = new(store, cov, work);
    rec   = new(store);
    setup_scenario();
    if (config_name == "sensor" && scenario == "self") begin
      if (fvm_dpi_init(FVM_CFG_SENSOR, chans.size()) != 0) fail("model init");
    end else if (config_name == "multicam") begin
      if (fvm_dpi_init(FVM_CFG_MULTICAM, chans.size()) != 0) fail("model init");
    end else begin
      fail({"no scenario ", scenario, " for configuration ", config_name});
    end
    foreach (chans[ch]) begin
      lavfi[ch] = "";
      if (fvm_dpi_channel(ch, 40, 0, 0, 28, 30, 32, 0, 51, 2, 0, 0, 0, 0, 2) != 0)
        fail("model channel set-up");
      prod.set_ring(ch, 64'h3000_0000 + fv_env_addr_t'(ch) * 64'h1000, DescEntries);
    end
    foreach (chans[ch]) for (int i = 0; i < frames; i++) code_frame(ch, i);
    foreach (chans[ch]) run_ring(ch);
    foreach (chans[ch]) begin
      sb.check_ffmpeg(ch);
      sb.final_check(ch);
      if (sb.chan(ch).wraps == 0) begin
        ring_errors++;
        $display("channel %0d: the ring never wrapped", ch);
      end
      if (sb.chan(ch).frames_checked != frames) begin
        ring_errors++;
        $display("channel %0d: %0d frames checked", ch, sb.chan(ch).frames_checked);
      end
    end
    sb.report();
    case (brk)
      "none": pass = sb.total() == 0 && ring_errors == 0;
      "byte":
      pass = sb.count("byte") == 1 && sb.count("ptr") == 0 && sb.count("recon") == 0 &&
        sb.count("status") == 0 && sb.count("other") == 0 && ring_errors == 0;
      "recon":
      pass = sb.count("recon") == 1 && sb.count("ffmpeg") == 1 && sb.count("byte") == 0 && sb.count(
        "ptr") == 0 && sb.count("status") == 0 && sb.count("other") == 0 && ring_errors == 0;
      "wrap", "wrptr": pass = sb.count("ptr") > 0;
      default: begin
        fail({"unknown fault ", brk});
        pass = 1'b0;
      end
    endcase
    if (brk != "none") begin
      $display("fault %0s: the scoreboard %0s it", brk, pass ? "reported" : "did not report");
    end
    if (pass && errors == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s (%0d errors)", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
