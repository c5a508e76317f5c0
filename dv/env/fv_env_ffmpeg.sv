// fv_env_ffmpeg: the environment's calls of ffmpeg through $system: raw yuv420p frames from a
// lavfi generator (testsrc2, mandelbrot, smptebars, ... with an optional filter chain), and
// the decoding of an Annex B stream to raw yuv420p frames in output (display) order. Each call
// fails (returns non-zero) when ffmpeg exits non-zero or writes anything to its error log.
class fv_env_ffmpeg;

  // True when the file exists and is empty.
  static function bit file_empty(string path);
    int fd;
    int c;
    fd = $fopen(path, "rb");
    if (fd == 0) return 1'b0;
    c = $fgetc(fd);
    $fclose(fd);
    return c < 0;
  endfunction

  static function int run(string cmd, string log);
    int rc;
    rc = $system({cmd, " > ", log, " 2>&1"});
    if (rc != 0) begin
      $display("fv_env_ffmpeg: exit status %0d: %s (log %s)", rc, cmd, log);
      return rc;
    end
    if (!file_empty(log)) begin
      $display("fv_env_ffmpeg: messages in %s: %s", log, cmd);
      return -1;
    end
    return 0;
  endfunction

  // frames raw yuv420p frames of w x h from the lavfi source (e.g. "testsrc2",
  // "mandelbrot"); filters, when not empty, is appended to the source as ",<filters>".
  static function int make_source(string source, int w, int h, int frames, string path,
                                  string filters = "");
    string src;
    src = $sformatf("%s=size=%0dx%0d:rate=30", source, w, h);
    if (filters != "") src = {src, ",", filters};
    return run(
      $sformatf(
        "ffmpeg -nostdin -hide_banner -v error -y -f lavfi -i \"%s\" -frames:v %0d %s",
        src,
        frames,
        {
          "-pix_fmt yuv420p -f rawvideo ", path
        }
      ),
      {
        path, ".log"
      }
    );
  endfunction

  // Decodes an Annex B stream to raw yuv420p frames (display order, cropped as the SPS says),
  // with every bitstream error fatal.
  static function int decode(string stream, string path);
    return run(
      $sformatf(
        "ffmpeg -nostdin -hide_banner -v error -err_detect +bitstream+buffer+explode %s",
        {
          "-y -i ", stream, " -fps_mode passthrough -f rawvideo -pix_fmt yuv420p ", path
        }
      ),
      {
        path, ".log"
      }
    );
  endfunction

endclass
