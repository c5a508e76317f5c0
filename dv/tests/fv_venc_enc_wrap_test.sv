// fv_venc_enc_wrap_test: a bitstream ring small enough to wrap inside NAL units, with an
// emulation prevention sequence straddling the wrap (doc/testplan.rst, top-level function:
// fv_venc_enc_ring_wrap_ep_multicam; race "emulation prevention straddling the ring wrap";
// doc/formats.rst, bitstream ring). Channel 0, best-effort, one-row slices; two frames of
// ffmpeg's testsrc2 (64x48) with noise and every luma value below 100 set to 0: the IDR frame at
// QP 0 (QP_OVR) codes I_PCM MBs whose zero samples need emulation prevention, the P frame at the
// channel's QP. The ring size is chosen from the model's stream: the smallest multiple of 256
// above the largest slice (doc/formats.rst: a slice must fit in the ring) at which some wrap
// falls between the bytes of a 00 00 03 sequence. The scoreboard then reads every byte across
// the wraps; the plan must hold such a wrap.
class fv_venc_enc_wrap_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 2;
  localparam int W = 64;
  localparam int H = 48;
  localparam int MaxRing = 64 * 1024;
  localparam string Filters = "noise=alls=60:allf=t,lutyuv=y=if(lt(val\\,100)\\,0\\,val)";

  int n_wraps;  // wraps of the chosen ring inside the stream
  int n_wraps_ep;  // of which inside a 00 00 03 sequence

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    n_wraps    = 0;
    n_wraps_ep = 0;
  endfunction

  // Wraps of a ring of s bytes (starting at offset 0) inside the expected stream of c, and how
  // many fall inside an emulation prevention sequence (the scoreboard's classification).
  function void count_wraps(chan_t c, int s, output int wraps, output int ep);
    fv_env_pkg::fv_env_sb_chan sc = sb.chan(c.ch);
    wraps = 0;
    ep    = 0;
    for (int p = s - 1; p + 1 < sc.exp_all.size(); p += s) begin
      wraps++;
      if (sb.wrap_kind(sc, p) == fv_env_pkg::FV_ENV_WRAP_EP) ep++;
    end
  endfunction

  virtual function int plan();
    chan_t c = add_chan(0, 1'b0);
    int    smin;
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = lavfi_frame("testsrc2", W, H, Frames, i, Filters);
      fv_env_pkg::fv_env_layout lay;
      if (f == null) return -1;
      lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(i));
      if (c.add_frame(
          f,
          lay,
          i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          i == 0,
          fv_env_pkg::FV_DSC_SLICE_ROW,
          i == 0,
          0
        ) != 0)
        return -1;
    end
    smin      = (c.largest_slice() / 256 + 1) * 256;
    c.bs_size = 0;
    for (int s = smin; s <= MaxRing; s += 256) begin
      int wr;
      int ep;
      count_wraps(c, s, wr, ep);
      if (ep > 0) begin
        c.bs_size  = s;
        n_wraps    = wr;
        n_wraps_ep = ep;
        break;
      end
    end
    if (c.bs_size == 0) c.bs_size = smin;
    $display("%s: stream of %0d bytes, largest slice %0d bytes: ring of %0d bytes, %0d wraps, %s",
             name, sb.chan(c.ch).exp_all.size(), c.largest_slice(), c.bs_size, n_wraps,
             $sformatf("%0d inside 00 00 03", n_wraps_ep));
    return 0;
  endfunction

  virtual function void check_plan();
    if (n_wraps_ep == 0)
      env.fail("plan: no ring size up to 64 KB puts a wrap inside a 00 00 03 sequence");
  endfunction

  virtual function void check_end();
    int got = sb.chan(chans[0].ch).wraps;
    if (got != n_wraps)
      env.fail($sformatf("the scoreboard read across %0d ring wraps, the plan has %0d", got, n_wraps
               ));
  endfunction

endclass
