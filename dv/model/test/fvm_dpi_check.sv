// Fulmar-VENC reference model: check of the DPI-C layer against the standalone encoder.
// Loads raw source frames through fvm_dpi_src_byte with a line pitch wider than the picture
// (the memory layout of a descriptor's source), codes an IDR frame and P frames through
// fvm_dpi_encode (with +bsame=N the N frames after the IDR frame as B frames that name it in
// both lists, fvm_dpi_same_ref), and compares the byte stream, the bitstream ring (with a wrap)
// and the reconstruction with the files fvm_enc wrote for the same parameters.
// Plusargs: +src=FILE +ref264=FILE +refrec=FILE +frames=N +bsame=N. Prints TEST PASSED last.
module fvm_dpi_check;
  import fvm_dpi_pkg::*;

  localparam int W = 176;
  localparam int H = 144;
  localparam int CW = 168;
  localparam int CH = 136;
  localparam int PITCH = 208;
  localparam int RING = 8192;
  localparam int RING_START = 8000;

  byte unsigned src_frame  [W * H * 3 / 2];
  byte unsigned ref_stream [            $];
  byte unsigned ref_rec    [            $];
  int           errors = 0;

  task automatic read_file(input string path, ref byte unsigned q[$]);
    int fd;
    int c;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("cannot open %s", path);
      errors++;
      return;
    end
    while (1) begin
      c = $fgetc(fd);
      if (c < 0) break;
      q.push_back(byte'(c));
    end
    $fclose(fd);
  endtask

  initial begin
    string src_path;
    string s264;
    string srec;
    int    frames;
    int    bsame;
    int    ftype;
    int    fd;
    int    rc;
    int    pos;
    int    rpos;
    int    ring_pos;
    int    n;
    if (!$value$plusargs("src=%s", src_path)) src_path = "src.yuv";
    if (!$value$plusargs("ref264=%s", s264)) s264 = "ref.264";
    if (!$value$plusargs("refrec=%s", srec)) srec = "ref_rec.yuv";
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    if (!$value$plusargs("bsame=%d", bsame)) bsame = 0;
    read_file(s264, ref_stream);
    read_file(srec, ref_rec);
    rc = fvm_dpi_init(FVM_CFG_MULTICAM, 2);
    rc |= fvm_dpi_channel(1, 40, 2, 0, 27, 29, 30, 0, 51, 2, 0, 0, 0, 0, 2);
    rc |= fvm_dpi_ring(1, RING, RING_START);
    if (rc != 0) begin
      $display("set-up failed");
      errors++;
    end
    fd = $fopen(src_path, "rb");
    if (fd == 0) begin
      $display("cannot open %s", src_path);
      errors++;
    end
    pos      = 0;
    rpos     = 0;
    ring_pos = RING_START;
    for (int f = 0; f < frames && fd != 0; f++) begin
      n = $fread(src_frame, fd);
      if (n != W * H * 3 / 2) begin
        $display("short source frame %0d", f);
        errors++;
        break;
      end
      // Luma at pitch PITCH, chroma planes at pitch PITCH / 2 (I420), crop at (4, 2).
      rc = fvm_dpi_src_begin(1, PITCH, PITCH / 2, 0, 4, 2, CW, CH);
      // Rows beyond the crop rectangle are not part of the memory image.
      for (int y = 0; y < 2 + CH; y++) begin
        for (int x = 0; x < W; x++) begin
          rc |= fvm_dpi_src_byte(1, 0, y * PITCH + x, int'(src_frame[y * W + x]));
        end
      end
      for (int y = 0; y < (2 + CH) / 2; y++) begin
        for (int x = 0; x < W / 2; x++) begin
          rc |= fvm_dpi_src_byte(1, 1, y * PITCH / 2 + x, int'(src_frame[W * H + y * W / 2 + x]));
          rc |= fvm_dpi_src_byte(
            1, 2, y * PITCH / 2 + x, int'(src_frame[W * H + W * H / 4 + y * W / 2 + x])
          );
        end
      end
      ftype = f == 0 ? 0 : (f <= bsame ? 2 : 1);
      rc |= fvm_dpi_same_ref(1, int'(ftype == 2));
      rc |= fvm_dpi_encode(1, ftype, f == 0 ? 1 : 0, 0, 1, 2, 1, -1, 2 * f, 0, 0, 0, 1);
      if (rc != 0) begin
        $display("frame %0d: encode failed: %s", f, fvm_dpi_error());
        errors++;
        break;
      end
      n = fvm_dpi_stream_size(1);
      for (int i = 0; i < n; i++) begin
        int b;
        b = fvm_dpi_stream_byte(1, i);
        if (pos + i >= ref_stream.size() || b != int'(ref_stream[pos + i])) begin
          if (errors < 10) $display("frame %0d: stream byte %0d differs", f, i);
          errors++;
        end
        if (fvm_dpi_ring_byte(1, ring_pos) != b) begin
          if (errors < 10) $display("frame %0d: ring byte %0d differs", f, ring_pos);
          errors++;
        end
        ring_pos = (ring_pos + 1) % RING;
      end
      pos += n;
      if (fvm_dpi_ring_wp(1) != ring_pos) begin
        $display("frame %0d: ring write pointer %0d, expected %0d", f, fvm_dpi_ring_wp(1),
                 ring_pos);
        errors++;
      end
      for (int p = 0; p < 3; p++) begin
        int pw;
        int ph;
        pw = p == 0 ? CW : CW / 2;
        ph = p == 0 ? CH : CH / 2;
        for (int y = 0; y < ph; y++) begin
          for (int x = 0; x < pw; x++) begin
            if (rpos >= ref_rec.size() || fvm_dpi_recon(1, p, x, y, 1) != int'(ref_rec[rpos])) begin
              if (errors < 10) begin
                $display("frame %0d: recon plane %0d (%0d,%0d) differs", f, p, x, y);
              end
              errors++;
            end
            rpos++;
          end
        end
      end
      if (fvm_dpi_frame_mbs(1) != ((CW + 15) / 16) * ((CH + 15) / 16)) begin
        $display("frame %0d: MB count %0d", f, fvm_dpi_frame_mbs(1));
        errors++;
      end
    end
    if (fd != 0) $fclose(fd);
    if (pos != ref_stream.size()) begin
      $display("stream length %0d, expected %0d", pos, ref_stream.size());
      errors++;
    end
    if (ring_pos >= RING_START) begin
      $display("the ring did not wrap (write pointer %0d)", ring_pos);
      errors++;
    end
    if (errors == 0) begin
      $display("%0d frames, %0d bytes compared", frames, pos);
      $display("TEST PASSED fvm_dpi_check");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED fvm_dpi_check");
      $fatal(1);
    end
    $finish;
  end
endmodule
