// fv_nbr_ut_defs_pkg: configuration and shared definitions of the neighbor-context testbench.
// FV_NBR_UT_SENSOR selects the sensor-node configuration, otherwise multi-camera. Besides the
// include files it holds the integer forms of the encodings and the packing functions of MVs
// (doc/interfaces.rst, records: x at the low half, quarter-pel, two's complement).
package fv_nbr_ut_defs_pkg;
`ifdef FV_NBR_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
`ifdef FV_NBR_UT_SENSOR
  localparam int UT_SENSOR = 1;
`else
  localparam int UT_SENSOR = 0;
`endif
  // Frame types, slice heights and the unused refIdx as integers
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  localparam int SLH_ROW = int'(FV_SLH_ROW);
  localparam int SLH_GROUP = int'(FV_SLH_GROUP);
  localparam int SLH_FRAME = int'(FV_SLH_FRAME);
  localparam int REF_NONE = -1;
  // MV component range (FV_MV_W bits, two's complement)
  localparam int MV_MIN = -(1 << (FV_MV_W - 1));
  localparam int MV_MAX = (1 << (FV_MV_W - 1)) - 1;
  // Beats of one 16-byte colocated record (doc/formats.rst, colocated motion data)
  localparam int UT_REC_BEATS = 16 / FV_MEM_BEAT_B;
  // Stage budget (doc/architecture.rst, MB pipeline)
  localparam int UT_STAGE_BUDGET = 200;
  // Write-back to published counter: transfer at edge t, counter visible from edge t + 2
  // (doc/nbr.rst, write-back pipelines)
  localparam int UT_SB_LAT = 2;
  // Query transfer to the earliest response (doc/nbr.rst, query service)
  localparam int UT_QRY_LAT = 4;

  function automatic logic [FV_MV2_W-1:0] mv_pack(int x, int y);
    logic [FV_MV2_W-1:0] v;
    v[FV_MV_X_LSB+:FV_MV_W] = FV_MV_W'(x);
    v[FV_MV_Y_LSB+:FV_MV_W] = FV_MV_W'(y);
    return v;
  endfunction

  function automatic int mv_x(logic [FV_MV2_W-1:0] v);
    return int'(signed'(v[FV_MV_X_LSB+:FV_MV_W]));
  endfunction

  function automatic int mv_y(logic [FV_MV2_W-1:0] v);
    return int'(signed'(v[FV_MV_Y_LSB+:FV_MV_W]));
  endfunction

  // refIdx: -1 (FV_REFIDX_NONE) or 0..1 as FV_REFIDX_W bits and back
  function automatic logic [FV_REFIDX_W-1:0] ref_pack(int r);
    return (r < 0) ? FV_REFIDX_NONE : FV_REFIDX_W'(r);
  endfunction

  function automatic int ref_int(logic [FV_REFIDX_W-1:0] r);
    return int'(signed'(r));
  endfunction

  function automatic string ft_name(int ft);
    if (ft == FT_I) return "I";
    if (ft == FT_P) return "P";
    return "B";
  endfunction

  function automatic string slh_name(int slh);
    if (slh == SLH_ROW) return "one-row";
    if (slh == SLH_GROUP) return "one-group";
    return "whole-frame";
  endfunction

  function automatic string mv_str(int x, int y);
    return $sformatf("(%0d, %0d)", x, y);
  endfunction
endpackage
