// fv_env_frame: one 4:2:0 picture in planar form (luma width x height, two chroma planes of
// width / 2 x height / 2), as ffmpeg's raw yuv420p frames hold it. Reads frame n of a raw file,
// appends itself to a raw file, crops, and compares with another frame sample by sample.
class fv_env_frame;

  int           width;
  int           height;
  byte unsigned y          [];
  byte unsigned cb         [];
  byte unsigned cr         [];
  // Display information of a reconstructed frame (ordering of decoder output).
  int           poc;
  int           idr_period;

  function new(int frame_w, int frame_h);
    width      = frame_w;
    height     = frame_h;
    y          = new[frame_w * frame_h];
    cb         = new[(frame_w / 2) * (frame_h / 2)];
    cr         = new[(frame_w / 2) * (frame_h / 2)];
    poc        = 0;
    idr_period = 0;
  endfunction

  function int frame_bytes();
    return width * height + 2 * (width / 2) * (height / 2);
  endfunction

  // Plane 0 luma, 1 Cb, 2 Cr.
  function int plane_w(int plane);
    return plane == 0 ? width : width / 2;
  endfunction

  function int plane_h(int plane);
    return plane == 0 ? height : height / 2;
  endfunction

  function byte unsigned get(int plane, int x, int yy);
    if (plane == 0) return y[yy*width+x];
    if (plane == 1) return cb[yy*(width/2)+x];
    return cr[yy*(width/2)+x];
  endfunction

  function void set(int plane, int x, int yy, byte unsigned v);
    if (plane == 0) y[yy*width+x] = v;
    else if (plane == 1) cb[yy*(width/2)+x] = v;
    else cr[yy*(width/2)+x] = v;
  endfunction

  // Frame index of a raw yuv420p file of this frame's size; 0 on success, -1 when the file
  // cannot be opened or is too short.
  function int read_file(string path, int index);
    int fd;
    int c;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    if ($fseek(fd, index * frame_bytes(), 0) != 0) begin
      $fclose(fd);
      return -1;
    end
    for (int p = 0; p < 3; p++) begin
      for (int yy = 0; yy < plane_h(p); yy++) begin
        for (int x = 0; x < plane_w(p); x++) begin
          c = $fgetc(fd);
          if (c < 0) begin
            $fclose(fd);
            return -1;
          end
          set(p, x, yy, fv_env_u8_t'(c));
        end
      end
    end
    $fclose(fd);
    return 0;
  endfunction

  // Appends the frame to a raw yuv420p file (fd opened for writing by the caller).
  function void write_fd(int fd);
    for (int p = 0; p < 3; p++) begin
      for (int yy = 0; yy < plane_h(p); yy++) begin
        for (int x = 0; x < plane_w(p); x++) $fwrite(fd, "%c", get(p, x, yy));
      end
    end
  endfunction

  // The w x h window at (x0, y0) (even values) as a new frame.
  function fv_env_frame crop(int x0, int y0, int w, int h);
    fv_env_frame f = new(w, h);
    for (int p = 0; p < 3; p++) begin
      int s = p == 0 ? 1 : 2;
      for (int yy = 0; yy < h / s; yy++) begin
        for (int x = 0; x < w / s; x++) f.set(p, x, yy, get(p, x0 / s + x, y0 / s + yy));
      end
    end
    f.poc        = poc;
    f.idr_period = idr_period;
    return f;
  endfunction

  // Number of samples that differ from other inside the w x h luma window at the origin (both
  // frames at least that large); first names the first difference.
  function int compare(fv_env_frame other, int w, int h, output string first);
    int n = 0;
    first = "";
    for (int p = 0; p < 3; p++) begin
      int s = p == 0 ? 1 : 2;
      for (int yy = 0; yy < h / s; yy++) begin
        for (int x = 0; x < w / s; x++) begin
          if (get(p, x, yy) != other.get(p, x, yy)) begin
            if (n == 0) begin
              first = $sformatf(
                "plane %0d (%0d,%0d): %0d, expected %0d",
                p,
                x,
                yy,
                get(
                  p, x, yy
                ),
                other.get(
                  p, x, yy
                )
              );
            end
            n++;
          end
        end
      end
    end
    return n;
  endfunction

endclass
