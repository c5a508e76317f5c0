// fv_md_ut_defs_pkg: configuration, shared definitions and figures of the mode-decision
// testbench. FV_MD_UT_SENSOR selects the sensor-node configuration, otherwise multi-camera.
// Widths and field numbers come from the include files and doc/md.rst (Ports of fv_md); the
// glue field numbers mirror fv_md_ut_dpi.cpp. Nothing here is taken from the design.
package fv_md_ut_defs_pkg;
`ifdef FV_MD_UT_SENSOR
  `include "fv_cfg_sensor.vh"
  localparam string CFG_NAME = "sensor-node";
  localparam int CFG_SENSOR = 1;
`else
  `include "fv_cfg_multicam.vh"
  localparam string CFG_NAME = "multi-camera";
  localparam int CFG_SENSOR = 0;
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  // md's chroma read port (doc/interfaces.rst, Chroma reads for mode decision)
  localparam int MD_CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);
  localparam int MD_CRD_W = 144;
  localparam int CRD_BEATS = 9;
  // Block-read latency md plans for (doc/md.rst, Ports of fv_md; doc/refc.rst, read pipeline)
  localparam int BRD_LAT = 7;
  // Frame types and MB kinds as integers
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  // Belt geometry per frame kind (0: P, 1: B): lease half-width K in tile columns and belt
  // rows (doc/belt.rst, Geometry)
  localparam int GEO_K[2] = '{FV_BELT_P_K, FV_BELT_B_K};
  localparam int GEO_ROWS[2] = '{CFG_P_BELT_ROWS, CFG_B_BELT_ROWS};
  // Stage budget in cycles per MB (doc/architecture.rst)
  localparam int MB_BUDGET = 200;

  // Field numbers of mdut_get (fv_md_ut_dpi.cpp, enum Field)
  localparam int G_MBX = 0;
  localparam int G_MBY = 1;
  localparam int G_POS = 2;
  localparam int G_GROW = 3;
  localparam int G_QP = 4;
  localparam int G_AVL = 5;
  localparam int G_DEPV = 6;
  localparam int G_DEP = 7;
  localparam int G_FLG = 8;
  localparam int G_BTOP = 9;  // 2 elements
  localparam int G_LUSE = 11;
  localparam int G_TYP = 12;  // 2
  localparam int G_PMVX = 14;  // 2
  localparam int G_PMVY = 16;  // 2
  localparam int G_FVLD = 18;  // 9
  localparam int G_FPD = 27;  // 9
  localparam int G_FMVX = 36;  // 18, element 2 pidx + l
  localparam int G_FMVY = 54;  // 18
  localparam int G_FCOST = 72;  // 9
  localparam int G_SKMVX = 81;
  localparam int G_SKMVY = 82;
  localparam int G_DREF = 83;  // 2
  localparam int G_DMVX = 85;  // 8
  localparam int G_DMVY = 93;  // 8
  localparam int G_MBK = 101;
  localparam int G_PT = 102;
  localparam int G_PD = 103;  // 4
  localparam int G_SPT = 107;  // 4
  localparam int G_REF = 111;  // 8
  localparam int G_MVX = 119;  // 8
  localparam int G_MVY = 127;  // 8
  localparam int G_MVDX = 135;  // 8
  localparam int G_MVDY = 143;  // 8
  localparam int G_I16M = 151;
  localparam int G_CIM = 152;
  localparam int G_INTRA = 153;
  localparam int G_SKIPC = 155;
  localparam int G_SKIPP = 156;
  localparam int G_JI16 = 157;
  localparam int G_JI4 = 158;
  localparam int G_JINT = 159;  // 5
  localparam int G_I4C = 164;  // 16
  localparam int G_I4M = 180;  // 16
  // Context fields of mdut_ctx
  localparam int C_I4A = 0;
  localparam int C_I4B = 1;
  localparam int C_TOP = 2;
  localparam int C_TRT = 3;
  localparam int C_TLY = 4;
  localparam int C_LFT = 5;
  localparam int C_TCB = 6;
  localparam int C_TCR = 7;
  localparam int C_LCB = 8;
  localparam int C_LCR = 9;
  localparam int C_TLCB = 10;
  localparam int C_TLCR = 11;

  function automatic string ft_name(int ft);
    if (ft == FT_I) return "I";
    if (ft == FT_P) return "P";
    return "B";
  endfunction

  function automatic string mbk_name(int k);
    case (k)
      0:       return "I4x4";
      1:       return "I16x16";
      2:       return "I_PCM";
      3:       return "P_Skip";
      4:       return "P inter";
      5:       return "B_Skip";
      6:       return "B_Direct_16x16";
      default: return "B inter";
    endcase
  endfunction

  // Sign extension of the low w bits of v
  function automatic int sx(longint v, int w);
    longint m = (longint'(1) << w) - 1;
    longint r = v & m;
    if (r[w-1]) r = r - (longint'(1) << w);
    return int'(r);
  endfunction

  // Packed MV of two components (x low)
  function automatic logic [FV_MV2_W-1:0] mv2(int x, int y);
    return {FV_MV_W'(y), FV_MV_W'(x)};
  endfunction

  function automatic logic [FV_MVD2_W-1:0] mvd2(int x, int y);
    return {FV_MVD_W'(y), FV_MVD_W'(x)};
  endfunction
endpackage
