// fv_fme_ut_frame: one frame of the fractional-search testbench: type, size in MBs, the FME
// bit of its frame-parameter table entry (FV_FTB_FME), the indices of its first and last MB
// and a copy of the reference picture of each list that the frame uses, as the belt's padding
// presents it (outside the picture the nearest picture pixel: the standard's coordinate
// clamp, doc/belt.rst, padding). The copy gives the region blocks of the frame's MBs while
// the model glue already holds the next frame.
class fv_fme_ut_frame;
  int  id;
  int  ft;
  int  fme;
  int  wmb;
  int  hmb;
  int  first_idx;
  int  last_idx;
  byte ref_px    [FV_NLIST][];  // pixel (x, y) at element W y + x

  function new(int id, int ft, int fme, int wmb, int hmb);
    this.id  = id;
    this.ft  = ft;
    this.fme = fme;
    this.wmb = wmb;
    this.hmb = hmb;
  endfunction

  function int width();
    return 16 * wmb;
  endfunction

  function int height();
    return 16 * hmb;
  endfunction

  // Frame tag: frames take the FV_TAG_N table entries in turn
  function int tag();
    return id % FV_TAG_N;
  endfunction

  // Copies the reference pictures from the model glue (after fmeut_frame)
  function void load();
    int lists;
    lists = (ft == FT_B) ? 2 : ((ft == FT_P) ? 1 : 0);
    for (int l = 0; l < lists; l++) begin
      ref_px[l] = new[width() * height()];
      for (int y = 0; y < height(); y++) begin
        for (int x = 0; x < width(); x++) begin
          int v;
          v = fmeut_ref(l, x, y);
          if (v < 0) fv_ut_report::fail("fmeut_ref refused a pixel");
          ref_px[l][width()*y+x] = byte'(v);
        end
      end
    end
  endfunction

  // Padded reference pixel of list l at frame coordinates (x, y)
  function logic [7:0] px(int l, int x, int y);
    int cx;
    int cy;
    if (ref_px[l].size() == 0) return 8'hxx;
    cx = (x < 0) ? 0 : ((x >= width()) ? width() - 1 : x);
    cy = (y < 0) ? 0 : ((y >= height()) ? height() - 1 : y);
    return ref_px[l][width()*cy+cx];
  endfunction

  // One block read of list l with top-left partition (px4, py4): pixel (i, j) at
  // [8 (FV_RD_BLK j + i) +: 8] (doc/interfaces.rst, belt read ports)
  function logic [FV_BRD_W-1:0] block(int l, int px4, int py4);
    logic [FV_BRD_W-1:0] b;
    for (int j = 0; j < UT_BLK; j++) begin
      for (int i = 0; i < UT_BLK; i++) begin
        b[8*(UT_BLK*j+i)+:8] = px(l, 4 * px4 + i, 4 * py4 + j);
      end
    end
    return b;
  endfunction
endclass
