// tb_fv_env_producer: self-test of the environment's frame producer. Checks, each against an
// independent reading of doc/formats.rst written here (literal offsets and bit positions):
//  - frames from ffmpeg's lavfi generators (testsrc2, mandelbrot, smptebars) placed with three
//    layouts (NV12 and I420, strides above the width, crops that leave padding on the right and
//    at the bottom): every coded sample at the address the descriptor's fields give (source
//    picture formula, replicated last column and row) equals the ffmpeg file's sample, and no
//    byte beyond the frame's samples is written;
//  - the descriptors in the ring (128 bytes at CH_DESC_BASE + 128 i, every field, reserved words
//    and status zero), the ring-full rule and the HEAD wrap; the doorbell is one APB write of
//    CH_DESC_HEAD; CH_DESC_TAIL and CH_BS_WR_PTR reads (field bits only), one CH_BS_RD_PTR write;
//  - the model fed from the memory image codes the same stream as the model fed from the file;
//  - the moving textures: determinism from the seed, pan, vertical and conveyor motion as exact
//    shifts (conveyor beyond +-64 pixels per frame), zoom as an exact 2x magnification about
//    the center after 16 frames of 1/16, texture detail.
// Plusargs: +test_name=NAME +work=DIR. Prints TEST PASSED last when every check held.
module tb_fv_env_producer;
  import fvm_dpi_pkg::*;
  import fv_env_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int SrcW = 80;
  localparam int SrcH = 48;
  localparam int NFrames = 3;
  // Reserved descriptor words (doc/formats.rst, descriptor layout).
  localparam fv_env_addr_t Reserved[3] = '{64'h3C, 64'h4C, 64'h5C};

  logic  pclk;
  // Waiver: the APB protocol checker takes PRESETn both as its asynchronous reset and in its
  // disable iff.
  /* verilator lint_off SYNCASYNCNET */
  logic  presetn;
  /* verilator lint_on SYNCASYNCNET */
  string test_name;
  string work;
  int    errors = 0;
  int    checks = 0;

  initial begin
    pclk = 1'b0;
    forever #5 pclk = ~pclk;
  end

  fv_apb_if apb (
    .PCLK   (pclk),
    .PRESETn(presetn)
  );

  fv_env_apb_slave u_slave (
    .PCLK   (pclk),
    .PRESETn(presetn),
    .PSEL   (apb.PSEL),
    .PENABLE(apb.PENABLE),
    .PWRITE (apb.PWRITE),
    .PADDR  (apb.PADDR),
    .PWDATA (apb.PWDATA),
    .PSTRB  (apb.PSTRB),
    .PPROT  (apb.PPROT),
    .PRDATA (apb.PRDATA),
    .PREADY (apb.PREADY),
    .PSLVERR(apb.PSLVERR)
  );

  fv_apb_protocol_chk #(
    .ADDR_W         (32),
    .MAX_WAIT_STATES(8)
  ) u_apb_chk (
    .PCLK   (pclk),
    .ref_clk(1'b0),
    .PRESETn(presetn),
    .PSEL   (apb.PSEL),
    .PENABLE(apb.PENABLE),
    .PWRITE (apb.PWRITE),
    .PADDR  (apb.PADDR),
    .PWDATA (apb.PWDATA),
    .PSTRB  (apb.PSTRB),
    .PPROT  (apb.PPROT),
    .PRDATA (apb.PRDATA),
    .PREADY (apb.PREADY),
    .PSLVERR(apb.PSLVERR)
  );

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge pclk);
    $display("watchdog: no result after %0d cycles", WatchdogCycles);
    $display("TEST FAILED %s", test_name);
    $fatal(1);
  end

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", msg);
    end
  endfunction

  // Sample of a raw yuv420p file (plane 0 Y, 1 U, 2 V) read byte by byte from the file.
  function automatic int file_sample(string path, int w, int h, int index, int plane, int x, int y);
    int fd;
    int ofs;
    int c;
    ofs = index * (w * h * 3 / 2);
    if (plane == 0) ofs += y * w + x;
    else ofs += w * h + (plane - 1) * (w / 2) * (h / 2) + y * (w / 2) + x;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    void'($fseek(fd, ofs, 0));
    c = $fgetc(fd);
    $fclose(fd);
    return c;
  endfunction

  function automatic bit [31:0] word(fv_axi_pkg::fv_axi_mem_store store, fv_env_addr_t a);
    bit [31:0] v;
    for (int k = 0; k < 4; k++) v[8*k+:8] = store.read_byte(a + fv_env_addr_t'(k));
    return v;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  // The coded picture of the descriptor at da, read by the source picture formulas of
  // doc/formats.rst, against frame index of the raw file.
  function automatic void check_source(fv_axi_pkg::fv_axi_mem_store store, fv_env_addr_t da,
                                       string path, int index, string what);
    bit           [31:0] ctrl;
    fv_env_addr_t        sy;
    fv_env_addr_t        scb;
    fv_env_addr_t        scr;
    int                  cx;
    int                  cy;
    int                  cw;
    int                  chh;
    int                  ys;
    int                  cs;
    int                  wmb;
    int                  hmb;
    int                  bad;
    bit                  i420;
    ctrl = word(store, da + 64'h00);
    i420 = (ctrl & 32'h10) != 0;
    cx   = int'(word(store, da + 64'h10) & 32'hFFFF);
    cy   = int'(word(store, da + 64'h10) >> 16);
    cw   = int'(word(store, da + 64'h14) & 32'hFFFF);
    chh  = int'(word(store, da + 64'h14) >> 16);
    ys   = int'(word(store, da + 64'h18) & 32'hFFFF);
    cs   = int'(word(store, da + 64'h18) >> 16);
    sy   = fv_env_addr_t'(word(store, da + 64'h20)) << 8;
    scb  = fv_env_addr_t'(word(store, da + 64'h24)) << 8;
    scr  = fv_env_addr_t'(word(store, da + 64'h28)) << 8;
    wmb  = (cw + 15) / 16;
    hmb  = (chh + 15) / 16;
    bad  = 0;
    for (int j = 0; j < 16 * hmb; j++) begin
      for (int i = 0; i < 16 * wmb; i++) begin
        int ip = min2(i, cw - 1);
        int jp = min2(j, chh - 1);
        int o = (cy + jp) * ys + cx + ip;
        int v = int'(store.read_byte(sy + fv_env_addr_t'(o)));
        bad += int'(v != file_sample(path, SrcW, SrcH, index, 0, cx + ip, cy + jp));
      end
    end
    for (int j = 0; j < 8 * hmb; j++) begin
      for (int i = 0; i < 8 * wmb; i++) begin
        int ip = min2(i, cw / 2 - 1);
        int jp = min2(j, chh / 2 - 1);
        int row = cy / 2 + jp;
        int col = cx / 2 + ip;
        int ob = i420 ? row * cs + col : row * cs + 2 * col;
        int cb = int'(store.read_byte(scb + fv_env_addr_t'(ob)));
        int cr = i420 ? int'(store.read_byte(
          scr + fv_env_addr_t'(ob)
        )) : int'(store.read_byte(
          scb + fv_env_addr_t'(ob) + 1
        ));
        bad += int'(cb != file_sample(path, SrcW, SrcH, index, 1, col, row));
        bad += int'(cr != file_sample(path, SrcW, SrcH, index, 2, col, row));
      end
    end
    check(bad == 0, $sformatf("%s: %0d coded samples differ from the file", what, bad));
  endfunction

  // Every descriptor field at da against d's values (doc/formats.rst, descriptor layout).
  function automatic void check_desc(fv_axi_pkg::fv_axi_mem_store store, fv_env_addr_t da,
                                     fv_env_desc d, string what);
    bit [31:0] c;
    c = word(store, da);
    check(
      c[1:0] == 2'(unsigned'(d.ftype)) && c[2] == d.idr && c[3] == d.sps_pps &&
          c[4] == d.i420 && c[9:8] == 2'(unsigned'(d.slice_h)) &&
          c[11:10] == 2'(unsigned'(d.dbf_idc)) && c[19:16] == 4'(unsigned'(d.alpha)) &&
          c[23:20] == 4'(unsigned'(d.beta)) && c[31:24] == 0 && c[15:12] == 0 && c[7:5] == 0,
      $sformatf("%s: CTRL 0x%08h", what, c));
    check(word(store, da + 64'h04) == {16'(d.poc), 16'(d.idr_pic_id)}, {what, ": PIC"});
    check(word(store, da + 64'h08) == d.deadline, {what, ": DEADLINE"});
    check(word(store, da + 64'h0C) == {23'd0, d.qp_ovr, 2'd0, 6'(d.qp)}, {what, ": QP"});
    check(word(store, da + 64'h10) == {16'(d.crop_y), 16'(d.crop_x)}, {what, ": CROP_XY"});
    check(word(store, da + 64'h14) == {16'(d.crop_h), 16'(d.crop_w)}, {what, ": CROP_WH"});
    check(word(store, da + 64'h18) == {16'(d.c_stride), 16'(d.y_stride)}, {what, ": STRIDE"});
    check(word(store, da + 64'h1C) == unsigned'(d.stab_n), {what, ": STAB_N"});
    check(word(store, da + 64'h20) == 32'(d.src_y >> 8), {what, ": SRC_Y"});
    check(word(store, da + 64'h24) == 32'(d.src_cb >> 8), {what, ": SRC_CB"});
    check(word(store, da + 64'h28) == 32'(d.src_cr >> 8), {what, ": SRC_CR"});
    check(word(store, da + 64'h2C) == 32'(d.stab >> 8), {what, ": STAB"});
    check(word(store, da + 64'h30) == 32'(d.l0_y >> 8), {what, ": L0_Y"});
    check(word(store, da + 64'h34) == 32'(d.l0_c >> 8), {what, ": L0_C"});
    check(word(store, da + 64'h38) == 32'(d.l0_col >> 8), {what, ": L0_COL"});
    check(word(store, da + 64'h40) == 32'(d.l1_y >> 8), {what, ": L1_Y"});
    check(word(store, da + 64'h44) == 32'(d.l1_c >> 8), {what, ": L1_C"});
    check(word(store, da + 64'h48) == 32'(d.l1_col >> 8), {what, ": L1_COL"});
    check(word(store, da + 64'h50) == 32'(d.rec_y >> 8), {what, ": REC_Y"});
    check(word(store, da + 64'h54) == 32'(d.rec_c >> 8), {what, ": REC_C"});
    check(word(store, da + 64'h58) == 32'(d.rec_col >> 8), {what, ": REC_COL"});
    foreach (Reserved[i]) check(word(store, da + Reserved[i]) == 0, {what, ": reserved word"});
    for (int o = 'h60; o < 'h80; o += 4) begin
      check(word(store, da + fv_env_addr_t'(o)) == 0, {what, ": status"});
    end
  endfunction

  // Model streams of channels 0 and 1 equal (frame coded from memory and from the file).
  function automatic void check_same_stream(string what);
    int n0 = fvm_dpi_stream_size(0);
    int n1 = fvm_dpi_stream_size(1);
    int bad = 0;
    if (n0 == n1) begin
      for (int i = 0; i < n0; i++) begin
        bad += int'(fvm_dpi_stream_byte(0, i) != fvm_dpi_stream_byte(1, i));
      end
    end
    check(n0 > 0 && n0 == n1 && bad == 0, $sformatf(
          "%s: stream from memory %0d bytes, from file %0d bytes, %0d differ", what, n0, n1, bad));
  endfunction

  // Loads frame index of the raw yuv420p file into the model's channel ch with l's crop.
  function automatic int model_from_file(int ch, string path, int index, fv_env_layout l);
    return fvm_dpi_src_file(ch, path, SrcW, SrcH, 0, index, l.crop_x, l.crop_y, l.crop_w, l.crop_h);
  endfunction

  // l's frame and crop as I420 at the frame's own pitch at base.
  function automatic fv_env_layout plain_layout(fv_env_layout l, fv_env_addr_t base);
    fv_env_layout p = new(
      0, l.src_w, l.src_h, l.src_w, l.src_w / 2, l.crop_x, l.crop_y, l.crop_w, l.crop_h, base
    );
    return p;
  endfunction

  task automatic test_textures();
    fv_env_texture t0 = new(17, FV_TEX_PAN, 5, 3);
    fv_env_texture t1 = new(17, FV_TEX_PAN, 5, 3);
    fv_env_texture t2 = new(18, FV_TEX_PAN, 5, 3);
    fv_env_texture tv = new(21, FV_TEX_VERTICAL, 0, 9);
    fv_env_texture tc = new(23, FV_TEX_CONVEYOR, 80);
    fv_env_texture tz = new(17, FV_TEX_ZOOM, 0, 0, 16);
    fv_env_frame   a;
    fv_env_frame   b;
    fv_env_frame   c;
    string         first;
    int            bad;
    int            diff;
    int            seen                                [256];
    int            distinct;
    a = t0.frame(0, 64, 48);
    b = t1.frame(0, 64, 48);
    check(a.compare(b, 64, 48, first) == 0, "texture: same seed, different frames");
    c    = t2.frame(0, 64, 48);
    diff = 0;
    for (int i = 0; i < 64 * 48; i++) diff += int'(a.y[i] != c.y[i]);
    check(diff > 64 * 48 / 2, $sformatf("texture: another seed changes only %0d samples", diff));
    distinct = 0;
    foreach (a.y[i]) seen[a.y[i]]++;
    foreach (seen[v]) distinct += int'(seen[v] != 0);
    check(distinct >= 64, $sformatf("texture: %0d distinct luma values", distinct));
    // Pan: frame 1 at (x, y) is frame 0 at (x + 5, y + 3).
    b   = t0.frame(1, 64, 48);
    bad = 0;
    for (int y = 0; y + 3 < 48; y++) begin
      for (int x = 0; x + 5 < 64; x++) bad += int'(b.get(0, x, y) != a.get(0, x + 5, y + 3));
    end
    check(bad == 0, $sformatf("texture: pan is not a shift by (5, 3): %0d samples", bad));
    // Vertical: frame 2 at (x, y) is frame 0 at (x, y + 18).
    a   = tv.frame(0, 64, 48);
    b   = tv.frame(2, 64, 48);
    bad = 0;
    for (int y = 0; y + 18 < 48; y++) begin
      for (int x = 0; x < 64; x++) bad += int'(b.get(0, x, y) != a.get(0, x, y + 18));
    end
    check(bad == 0, $sformatf("texture: vertical motion is not a shift by 18: %0d samples", bad));
    // Conveyor: band rows move right by 80 (beyond +-64), other rows stand still.
    check(tc.dx > 64, "texture: conveyor speed within +-64");
    a    = tc.frame(0, 256, 48);
    b    = tc.frame(1, 256, 48);
    bad  = 0;
    diff = 0;
    for (int y = 0; y < 48; y++) begin
      for (int x = 80; x < 256; x++) begin
        if (y >= tc.band_y0 && y < tc.band_y0 + tc.band_h)
          bad += int'(b.get(0, x, y) != a.get(0, x - 80, y));
        else bad += int'(b.get(0, x, y) != a.get(0, x, y));
        diff += int'(b.get(0, x, y) != a.get(0, x, y));
      end
    end
    check(bad == 0 && diff > 0, $sformatf("texture: conveyor: %0d samples off, %0d moved", bad, diff
          ));
    // Zoom: frame 0 is the unscaled texture, frame 1 differs, and frame 16 (scale 512 / 256) is
    // frame 0 magnified twice about the center: its sample at (32 + 2 u, 24 + 2 v) is frame 0's
    // at (32 + u, 24 + v).
    a   = tz.frame(0, 64, 48);
    b   = t0.frame(0, 64, 48);
    bad = a.compare(b, 64, 48, first);
    check(bad == 0, {"texture: zoom frame 0 is not the texture: ", first});
    b = tz.frame(1, 64, 48);
    check(a.compare(b, 64, 48, first) > 64 * 48 / 4, "texture: zoom frame 1 too close to frame 0");
    b   = tz.frame(16, 64, 48);
    bad = 0;
    for (int v = -12; v < 12; v++) begin
      for (int u = -16; u < 16; u++) begin
        bad += int'(b.get(0, 32 + 2 * u, 24 + 2 * v) != a.get(0, 32 + u, 24 + v));
      end
    end
    check(bad == 0, $sformatf("texture: zoom frame 16 is not frame 0 magnified: %0d samples", bad));
  endtask

  initial begin
    fv_axi_pkg::fv_axi_mem_store store;
    fv_apb_pkg::fv_apb_agent     agent;
    fv_apb_pkg::fv_apb_regs      regs;
    fv_env_producer              prod;
    fv_env_layout                lay      [3];
    string                       src      [3];
    string                       names    [3];
    fv_env_desc                  d;
    fv_env_layout                plain;
    bit                          slverr;
    int                          idx;
    int                          tail;
    int                          n_before;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fv_env_producer";
    if (!$value$plusargs("work=%s", work)) work = ".";
    store = new();
    agent = new(apb);
    regs  = new(agent);
    prod  = new(store, regs, work);
    agent.start();
    repeat (4) @(posedge pclk);
    presetn <= 1'b1;
    names = '{"testsrc2", "mandelbrot", "smptebars"};
    foreach (names[k]) begin
      src[k] = prod.lavfi_file(names[k], SrcW, SrcH, NFrames);
      check(src[k] != "", {"ffmpeg could not make ", names[k]});
    end
    // NV12, stride 96, crop (4, 2) 72 x 40: coded 80 x 48 with padding right and bottom.
    lay[0] = new(1, SrcW, SrcH, 96, 96, 4, 2, 72, 40, 64'h10_0000);
    // I420, strides 112 and 64, no crop.
    lay[1] = new(0, SrcW, SrcH, 112, 64, 0, 0, 64, 48, 64'h20_0000);
    // I420, strides 80 and 48 (the frame's own width), crop (6, 4) 66 x 34.
    lay[2] = new(0, SrcW, SrcH, 80, 48, 6, 4, 66, 34, 64'h30_0000);
    prod.set_ring(0, 64'h40_0000, 4);
    check(fvm_dpi_init(FVM_CFG_MULTICAM, 2) == 0, "model init");
    for (int ch = 0; ch < 2; ch++) begin
      check(fvm_dpi_channel(ch, 40, 0, 0, 28, 30, 32, 0, 51, 2, 0, 0, 0, 0, 2) == 0,
            "model channel");
    end
    tail = 0;
    foreach (lay[l]) begin
      automatic string why = lay[l].check(4096, 2304);
      check(why == "", $sformatf("layout %0d: %s", l, why));
      for (int k = 0; k < 3; k++) begin
        fv_env_frame            f;
        automatic int           fi = (k + l) % NFrames;
        automatic fv_env_layout at;
        f        = prod.file_frame(src[k], SrcW, SrcH, fi);
        n_before = store.mem.size();
        check(f != null, {"cannot read ", src[k]});
        if (f == null) continue;
        // The layout's parameters at a fresh address for each frame.
        at = new(
          lay[l].nv12,
          SrcW,
          SrcH,
          lay[l].y_stride,
          lay[l].c_stride,
          lay[l].crop_x,
          lay[l].crop_y,
          lay[l].crop_w,
          lay[l].crop_h,
          lay[l].src_y + fv_env_addr_t'(k) * 64'h1_0000
        );
        prod.place(f, at);
        check(store.mem.size() - n_before == SrcW * SrcH * 3 / 2, $sformatf(
              "layout %0d: %0d bytes written for a frame of %0d",
              l,
              store.mem.size() - n_before,
              SrcW * SrcH * 3 / 2
              ));
        d            = new();
        d.ftype      = k == 0 ? FV_DSC_TYPE_I : FV_DSC_TYPE_P;
        d.idr        = k == 0;
        d.sps_pps    = k != 1;
        d.slice_h    = (k + l) % 4;
        d.dbf_idc    = (k + 2 * l) % 3;
        d.alpha      = -3 + k;
        d.beta       = 6 - 2 * l;
        d.poc        = 2 * k + 256 * l;
        d.idr_pic_id = 7 + l;
        d.deadline   = 32'h8000_0000 + unsigned'(1000 * k);
        d.qp         = 20 + k;
        d.qp_ovr     = l[0];
        d.set_source(at);
        d.l0_y    = 64'h50_0000 + fv_env_addr_t'(256 * k);
        d.l0_c    = 64'h51_0000;
        d.l0_col  = 64'h51_8000 + fv_env_addr_t'(256 * l);
        d.stab    = 64'h58_0000 + fv_env_addr_t'(256 * k);
        d.stab_n  = 3 * k + l;
        d.l1_y    = 64'h52_0000;
        d.l1_c    = 64'h53_0000;
        d.l1_col  = 64'h54_0000;
        d.rec_y   = 64'h55_0000;
        d.rec_c   = 64'h56_0000;
        d.rec_col = 64'h57_0000;
        idx       = prod.push_desc(0, d, tail);
        if (idx < 0) begin
          // Ring full (three descriptors ahead of TAIL in a ring of four): hardware takes two.
          check(prod.free_entries(0, tail) == 0 && (prod.desc_head[0] + 1) % 4 == tail,
                "descriptor refused with room in the ring");
          tail = (tail + 2) % 4;
          idx  = prod.push_desc(0, d, tail);
        end
        check(idx >= 0, "descriptor refused after TAIL moved");
        check_desc(store, 64'h40_0000 + fv_env_addr_t'(128 * idx), d, $sformatf(
                   "descriptor %0d", idx));
        check_source(store, 64'h40_0000 + fv_env_addr_t'(128 * idx), src[k], fi, $sformatf(
                     "layout %0d source %s", l, names[k]));
        // Doorbell: one APB write of CH_DESC_HEAD (channel 0 at 0x100, offset 0x02C).
        agent.monitor.done.delete();
        prod.doorbell(0, slverr);
        // The monitor records the transfer at the edge that completes it.
        @(posedge pclk);
        begin
          automatic int n_wr = 0;
          automatic bit ok = 1'b0;
          foreach (agent.monitor.done[t]) begin
            if (!agent.monitor.done[t].write) continue;
            n_wr++;
            ok = agent.monitor.done[t].addr == 32'h12C &&
                 agent.monitor.done[t].wdata == unsigned'(prod.desc_head[0]);
          end
          check(!slverr && n_wr == 1 && ok, $sformatf("doorbell of HEAD %0d", prod.desc_head[0]));
        end
        u_slave.slv_set(32'h130, unsigned'(tail));
        begin
          int t;
          prod.read_tail(0, t, slverr);
          check(!slverr && t == tail, "CH_DESC_TAIL read");
        end
        // The model coding the memory image equals the model coding the same picture from the
        // file (IDR frames). fvm_dpi_src_file sizes the model's planes for the crop's rows only
        // and copies the whole file frame, which overruns them when the crop ends above the last
        // row, so it is used only for a crop that reaches the last row; other crops are compared
        // with a second placement as I420 at the frame's own pitch.
        if (k == 0) begin
          check(prod.load_model(0, at) == 0, "model load from memory");
          if (lay[l].crop_y + lay[l].crop_h == SrcH) begin
            check(model_from_file(1, src[k], fi, lay[l]) == 0, "model load from file");
          end else begin
            plain = plain_layout(lay[l], 64'h60_0000 + fv_env_addr_t'(l) * 64'h1_0000);
            prod.place(f, plain);
            check(prod.load_model(1, plain) == 0, "model load from the second placement");
          end
          for (int ch = 0; ch < 2; ch++) check(d.model_encode(ch) == 0, fvm_dpi_error());
          check_same_stream($sformatf("layout %0d", l));
        end
      end
    end
    check(prod.desc_head[0] != 0 && tail != 0, "the descriptor ring did not wrap");
    // Bitstream ring pointers of channel 1 (channel base 0x200): CH_BS_WR_PTR at 0x5C keeps
    // bits 27:0, CH_BS_RD_PTR at 0x60 is one write of the whole register.
    begin
      int wp;
      int n_wr;
      bit ok;
      u_slave.slv_set(32'h25C, 32'hF000_0123);
      prod.read_bs_wr_ptr(1, wp, slverr);
      check(!slverr && wp == 'h123, $sformatf("CH_BS_WR_PTR read as %0h", wp));
      // The monitor records a transfer at the edge that completes it, which may follow the
      // task's return: the read before may still be recorded after the delete.
      agent.monitor.done.delete();
      prod.write_bs_rd_ptr(1, 'h0ABCDEF, slverr);
      @(posedge pclk);
      n_wr = 0;
      ok   = 1'b0;
      foreach (agent.monitor.done[t]) begin
        if (!agent.monitor.done[t].write) continue;
        n_wr++;
        ok = agent.monitor.done[t].addr == 32'h260 && agent.monitor.done[t].wdata == 32'h0ABCDEF;
      end
      check(!slverr && n_wr == 1 && ok, "CH_BS_RD_PTR write");
    end
    test_textures();
    check(fv_chk_log_pkg::fv_chk_log::unexpected_total() == 0, "APB protocol violations");
    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s", test_name);
      $fatal(1);
    end
    $finish;
  end

endmodule
