// fv_env_cov: functional coverage of the top-level environment (doc/testplan.rst cover points),
// sampled from the reference model's per-MB decisions of each coded frame (sample_frame, through
// fvm_dpi_mb), from the scoreboard's ring reads (sample_wrap) and from the environment's monitor
// of channel switches (sample_switch). Built with Verilator --coverage-user; the counts are read
// from the coverage data file with verilator_coverage, never from get_coverage().
// Clamped centers: per list, the coarse center (FVM_MBF_CTR*) differs from the rounded
// predictor (pmv + 8) >> 4 on a side; the cause is the frame clamp when the center equals the
// frame bound of doc/algorithms-me.rst (search center), else the belt (or level) clamp.
// Waiver: the environment's classes are a library of which each test uses a part; slang reports
// the methods and constructors that other tests call as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-class-method"
`pragma diagnostic ignore="-Wunused-constructor"
// verilog_format: on
class fv_env_cov;

  int mbk;
  int pt;
  int qp;
  int stype;
  int sheight;
  int i4m;
  int i16m;
  int cim;
  int side;
  int cause;
  int wrap;
  int sw;

  covergroup cg_mb;
    cp_kind: coverpoint mbk {
      bins i4 = {0};
      bins i16 = {1};
      bins ipcm = {2};
      bins p_skip = {3};
      bins p_inter = {4};
      bins b_skip = {5};
      bins b_direct = {6};
      bins b_inter = {7};
    }
    cp_qp: coverpoint qp {
      bins q0_9 = {[0 : 9]};
      bins q10_19 = {[10 : 19]};
      bins q20_29 = {[20 : 29]};
      bins q30_39 = {[30 : 39]};
      bins q40_51 = {[40 : 51]};
    }
  endgroup

  // Inter MBs: partition type in P and B slices.
  covergroup cg_part;
    cp_part: coverpoint pt {bins p16x16 = {0}; bins p16x8 = {1}; bins p8x16 = {2}; bins p8x8 = {3};}
    cp_stype: coverpoint stype {bins p = {1}; bins b = {2};}
    x_part_stype: cross cp_part, cp_stype;
  endgroup

  covergroup cg_i4;
    cp_mode: coverpoint i4m {
      bins vertical = {0};
      bins horizontal = {1};
      bins dc = {2};
      bins diag_down_left = {3};
      bins diag_down_right = {4};
      bins vertical_right = {5};
      bins horizontal_down = {6};
      bins vertical_left = {7};
      bins horizontal_up = {8};
    }
  endgroup

  covergroup cg_i16;
    cp_mode: coverpoint i16m {
      bins vertical = {0}; bins horizontal = {1}; bins dc = {2}; bins plane = {3};
    }
  endgroup

  covergroup cg_chroma;
    cp_mode: coverpoint cim {
      bins dc = {0}; bins horizontal = {1}; bins vertical = {2}; bins plane = {3};
    }
  endgroup

  covergroup cg_center;
    cp_side: coverpoint side {bins left = {0}; bins right = {1}; bins top = {2}; bins bottom = {3};}
    cp_cause: coverpoint cause {bins frame = {0}; bins belt = {1};}
    x_side_cause: cross cp_side, cp_cause;
  endgroup

  covergroup cg_slice;
    cp_stype: coverpoint stype {bins i = {0}; bins p = {1}; bins b = {2};}
    cp_height: coverpoint sheight {bins row = {0}; bins group = {1}; bins frame = {2};}
    x_stype_height: cross cp_stype, cp_height;
  endgroup

  covergroup cg_ring;
    cp_wrap: coverpoint wrap {
      bins plain = {FV_ENV_WRAP_PLAIN};
      bins start_code = {FV_ENV_WRAP_START_CODE};
      bins ep = {FV_ENV_WRAP_EP};
      bins slice_end = {FV_ENV_WRAP_SLICE_END};
    }
  endgroup

  covergroup cg_switch;
    cp_point: coverpoint sw {
      bins group_boundary = {FV_ENV_SW_GROUP};
      bins ring_full = {FV_ENV_SW_RING_FULL};
      bins resume = {FV_ENV_SW_RESUME};
    }
  endgroup

  function new();
    cg_mb     = new();
    cg_part   = new();
    cg_i4     = new();
    cg_i16    = new();
    cg_chroma = new();
    cg_center = new();
    cg_slice  = new();
    cg_ring   = new();
    cg_switch = new();
  endfunction

  // Clamp side of one component: -1 not clamped, else lo_side / lo_side + 1 (the hi side).
  static function int clamp_side(int ctr, int g, int lo_side);
    if (ctr > g) return lo_side;
    if (ctr < g) return lo_side + 1;
    return -1;
  endfunction

  function void sample_center(int ctr, int pmv, int frame_lo, int frame_hi, int lo_side);
    int g = (pmv + 8) >>> 4;
    side = clamp_side(ctr, g, lo_side);
    if (side < 0) return;
    cause = (ctr == frame_lo || ctr == frame_hi) ? 0 : 1;
    cg_center.sample();
  endfunction

  // Every MB decision of the frame the model coded last on channel ch; ftype and slice_h are
  // the frame's type and effective slice height (FV_DSC_SLICE_ROW .. _FRAME).
  function void sample_frame(int ch, int ftype, int slice_h);
    int n;
    int w_mb;
    stype   = ftype;
    sheight = slice_h;
    cg_slice.sample();
    n    = fvm_dpi_frame_mbs(ch);
    // fvm_dpi_mb is by raster address; the frame's width in MBs follows from its row records.
    w_mb = n / rows_of(ch);
    for (int a = 0; a < n; a++) begin
      mbk = fvm_dpi_mb(ch, a, FVM_MBF_MBK, 0);
      qp  = fvm_dpi_mb(ch, a, FVM_MBF_QP, 0);
      cg_mb.sample();
      if (mbk == int'(FV_MBK_P_INTER) || mbk == int'(FV_MBK_B_INTER)) begin
        pt = fvm_dpi_mb(ch, a, FVM_MBF_PT, 0);
        cg_part.sample();
      end
      if (mbk == int'(FV_MBK_I4)) begin
        for (int b = 0; b < 16; b++) begin
          i4m = fvm_dpi_mb(ch, a, FVM_MBF_I4M, b);
          cg_i4.sample();
        end
      end
      if (mbk == int'(FV_MBK_I16)) begin
        i16m = fvm_dpi_mb(ch, a, FVM_MBF_I16M, 0);
        cg_i16.sample();
      end
      if (mbk == int'(FV_MBK_I4) || mbk == int'(FV_MBK_I16)) begin
        cim = fvm_dpi_mb(ch, a, FVM_MBF_CIM, 0);
        cg_chroma.sample();
      end
      if (ftype != FV_DSC_TYPE_I) begin
        int x0 = 16 * (a % w_mb);
        int y0 = 16 * (a / w_mb);
        for (int l = 0; l < (ftype == FV_DSC_TYPE_B ? 2 : 1); l++) begin
          sample_center(fvm_dpi_mb(ch, a, FVM_MBF_CTRX, l), fvm_dpi_mb(ch, a, FVM_MBF_PMVX, l),
                        (-x0 - 16 + 3) >>> 2, (16 * w_mb - x0) >>> 2, 0);
          sample_center(fvm_dpi_mb(ch, a, FVM_MBF_CTRY, l), fvm_dpi_mb(ch, a, FVM_MBF_PMVY, l),
                        (-y0 - 16 + 3) >>> 2, (16 * (n / w_mb) - y0) >>> 2, 2);
        end
      end
    end
  endfunction

  // MB rows of the frame the model coded last (rows with a record).
  static function int rows_of(int ch);
    int r = 0;
    while (fvm_dpi_row(ch, r, FVM_ROW_LEAD) >= 0) r++;
    return r > 0 ? r : 1;
  endfunction

  function void sample_wrap(int kind);
    wrap = kind;
    cg_ring.sample();
  endfunction

  function void sample_switch(int kind);
    sw = kind;
    cg_switch.sample();
  endfunction

endclass

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
