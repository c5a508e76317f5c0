// fv_env_sb_chan: the scoreboard's state of one channel: its bitstream ring (base, size, the
// software read pointer), the whole expected byte stream with its slice ends, the bytes read
// from the ring so far, and per frame in coding order the expected reconstruction, byte count,
// slice count and stream position at the frame's end; the checked reconstructions (cropped)
// for the ffmpeg comparison. A channel with a frame expected to fail (BUS_ERROR, ABORTED, NEED_IDR)
// is deferred: its published bytes are kept and compared at each frame's completion, when its
// status says how many of them belong to the frame.
class fv_env_sb_chan;

  int           ch;
  bit           ring_set;
  fv_env_addr_t ring_base;
  int           ring_size;
  int           ring_start;
  int           rd_ptr;
  byte unsigned exp_all           [$];
  int           slice_end         [$];
  bit           is_slice_end[int];
  int           consumed;
  byte unsigned got_all           [$];
  // Per frame, coding order, frames not yet checked.
  fv_env_frame  exp_rec           [$];
  int           exp_bytes         [$];
  int           exp_slices        [$];
  int           exp_end           [$];
  int           exp_crop_w        [$];
  int           exp_crop_h        [$];
  int           exp_code          [$];  // expected FSTAT code
  int           exp_start         [$];  // position of the frame's first byte in exp_all
  // Deferred comparison: the bytes of got_all accounted for by completed frames, and the bytes
  // of the frames that completed OK (the decoder's input).
  bit           deferred;
  int           chk_pos;
  byte unsigned ok_bytes          [$];
  int           frames_failed;
  // Checked frames.
  fv_env_frame  rtl_rec           [$];
  int           idr_period;
  int           frames_expected;
  int           frames_checked;
  int           wraps;

  function new(int channel);
    ch              = channel;
    ring_base       = 0;
    ring_size       = 0;
    ring_start      = 0;
    rd_ptr          = 0;
    ring_set        = 1'b0;
    consumed        = 0;
    idr_period      = -1;
    frames_expected = 0;
    frames_checked  = 0;
    wraps           = 0;
    deferred        = 1'b0;
    chk_pos         = 0;
    frames_failed   = 0;
  endfunction

endclass
