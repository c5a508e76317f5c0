// Fulmar-VENC reference model: DPI-C imports of dv/model/src/fvm_dpi.cpp for the scoreboard
// and the unit testbenches. Link the model library (make -C dv/model lib) into the simulation.
// Frame level per channel: fvm_dpi_init, fvm_dpi_channel, fvm_dpi_ring, a source
// (fvm_dpi_src_begin + fvm_dpi_src_byte, or fvm_dpi_src_file), fvm_dpi_encode, then the
// getters. Getters return FVM_NONE for a field or index that does not exist.
package fvm_dpi_pkg;

  // Every user of the package reads only some of its field numbers.
  /* verilator lint_off UNUSEDPARAM */

  localparam int FVM_NONE = -(1 << 30);

  // Configurations of fvm_dpi_init.
  localparam int FVM_CFG_MULTICAM = 0;
  localparam int FVM_CFG_SENSOR = 1;

  // MB fields of fvm_dpi_mb (idx: element; quadrant/list arrays use 2q + l, partitions 2k + l).
  localparam int FVM_MBF_POS = 0;  // coding-order position
  localparam int FVM_MBF_QP = 1;  // QP_row
  localparam int FVM_MBF_MBK = 2;  // final kind, FV_MBK_* encoding
  localparam int FVM_MBF_MBK_MD = 3;  // kind chosen by mode decision, FV_MBK_*
  localparam int FVM_MBF_PT = 4;  // partition type FV_PT_* (inter)
  localparam int FVM_MBF_MB_TYPE = 5;  // mb_type code (-1 for skipped MBs)
  localparam int FVM_MBF_CBP = 6;  // coded_block_pattern as coded
  localparam int FVM_MBF_BITS = 7;  // coded size counted by rate control
  localparam int FVM_MBF_BOUND = 8;  // I_PCM bound BITS
  localparam int FVM_MBF_PCM_FB = 9;  // I_PCM fallback taken
  localparam int FVM_MBF_CARRIER = 10;  // holds the row's mb_qp_delta
  localparam int FVM_MBF_I16M = 11;
  localparam int FVM_MBF_CIM = 12;
  localparam int FVM_MBF_I4M = 13;  // idx luma4x4BlkIdx: decided Intra4x4 mode
  localparam int FVM_MBF_REF = 14;  // idx 2q + l: ref_idx of quadrant q's corner block
  localparam int FVM_MBF_MVX = 15;  // idx 2q + l: final MV of quadrant q's corner block
  localparam int FVM_MBF_MVY = 16;
  localparam int FVM_MBF_PD = 17;  // idx k: B partition direction (syntax)
  localparam int FVM_MBF_SUB = 18;  // idx q: sub_mb_type
  localparam int FVM_MBF_MVDX = 19;  // idx 2k + l
  localparam int FVM_MBF_MVDY = 20;
  localparam int FVM_MBF_NNZ = 21;  // idx luma4x4BlkIdx 0..15, Cb 16..19, Cr 20..23
  localparam int FVM_MBF_PMVX = 22;  // idx l: 16x16 predictor of motion search
  localparam int FVM_MBF_PMVY = 23;
  localparam int FVM_MBF_SKMVX = 24;  // P_Skip MV
  localparam int FVM_MBF_SKMVY = 25;
  localparam int FVM_MBF_TYPES = 26;  // idx 0, 1: partition types of mode filtering
  localparam int FVM_MBF_J_INTER = 27;  // idx pt (B: 4 B_Direct_16x16); 2^20 if none
  localparam int FVM_MBF_J_I16 = 28;
  localparam int FVM_MBF_J_I4 = 29;
  localparam int FVM_MBF_I4C = 30;  // idx luma4x4BlkIdx: coded mode (FV_I4C layout)
  localparam int FVM_MBF_CTRX = 31;  // idx l: clamped coarse center, grid units
  localparam int FVM_MBF_CTRY = 32;

  // Row fields of fvm_dpi_row.
  localparam int FVM_ROW_LEAD = 0;
  localparam int FVM_ROW_TRAIL = 1;
  localparam int FVM_ROW_ALL_SKIP = 2;
  localparam int FVM_ROW_QP = 3;
  localparam int FVM_ROW_CARRIER = 4;
  localparam int FVM_ROW_BITS = 5;
  localparam int FVM_ROW_QPD_POS = 6;
  localparam int FVM_ROW_PCMN = 7;
  localparam int FVM_ROW_FIRST = 8;

  // Slice fields of fvm_dpi_slice.
  localparam int FVM_SLC_FIRST_MB = 0;
  localparam int FVM_SLC_MBS = 1;
  localparam int FVM_SLC_QP = 2;
  localparam int FVM_SLC_OFFSET = 3;
  localparam int FVM_SLC_LEN = 4;
  localparam int FVM_SLC_SPS_PPS = 5;

  // Motion-search fields of fvm_dpi_me_get (l list, p PIDX, k index).
  localparam int FVM_ME_CTR_GX = 0;
  localparam int FVM_ME_CTR_GY = 1;
  localparam int FVM_ME_COARSE_MVX = 2;  // k 0 BEST1, 1 BEST2 (quarter-pel)
  localparam int FVM_ME_COARSE_MVY = 3;
  localparam int FVM_ME_COARSE_COST = 4;
  localparam int FVM_ME_RFN_MVX = 5;  // quarter-pel
  localparam int FVM_ME_RFN_MVY = 6;
  localparam int FVM_ME_RFN_COST = 7;
  localparam int FVM_ME_RFN_WIN = 8;
  localparam int FVM_ME_RFN_NC = 9;  // k in FV_NC_* order
  localparam int FVM_ME_TYPES = 10;  // k 0, 1
  localparam int FVM_ME_FRAC_MVX = 11;
  localparam int FVM_ME_FRAC_MVY = 12;
  localparam int FVM_ME_FRAC_COST = 13;
  localparam int FVM_ME_PART_VLD = 14;
  localparam int FVM_ME_PART_PD = 15;
  localparam int FVM_ME_PART_MVX = 16;
  localparam int FVM_ME_PART_MVY = 17;
  localparam int FVM_ME_PART_COST = 18;
  localparam int FVM_ME_BI_COST = 19;
  localparam int FVM_ME_NCAND = 20;  // refinement windows of list l
  localparam int FVM_ME_CAND_MVX = 21;  // k window index (quarter-pel)
  localparam int FVM_ME_CAND_MVY = 22;
  /* verilator lint_on UNUSEDPARAM */

  // Set-up.
  import "DPI-C" function int fvm_dpi_init(
    input int cfg,
    input int num_ch
  );
  import "DPI-C" function int fvm_dpi_channel(
    input int ch,
    input int level_idc,
    input int cqpo,
    input int rc_mode,
    input int qp_i,
    input int qp_p,
    input int qp_b,
    input int qp_min,
    input int qp_max,
    input int dqp_row,
    input int tgt_i,
    input int tgt_p,
    input int tgt_b,
    input int gain,
    input int max_num_ref_frames
  );
  import "DPI-C" function int fvm_dpi_ring(
    input int ch,
    input int size,
    input int start
  );

  // Source.
  import "DPI-C" function int fvm_dpi_src_begin(
    input int ch,
    input int y_stride,
    input int c_stride,
    input int nv12,
    input int crop_x,
    input int crop_y,
    input int crop_w,
    input int crop_h
  );
  import "DPI-C" function int fvm_dpi_src_byte(
    input int ch,
    input int plane,
    input int offset,
    input int value
  );
  import "DPI-C" function int fvm_dpi_src_file(
    input int    ch,
    input string path,
    input int    width,
    input int    height,
    input int    nv12,
    input int    index,
    input int    crop_x,
    input int    crop_y,
    input int    crop_w,
    input int    crop_h
  );

  // Frame encode and results. fvm_dpi_same_ref(ch, 1) before fvm_dpi_encode: that one B frame
  // names one picture in L0 and L1 (descriptor L0_Y equal to L1_Y), the channel's last reference.
  import "DPI-C" function int fvm_dpi_same_ref(
    input int ch,
    input int same
  );
  import "DPI-C" function int fvm_dpi_encode(
    input int ch,
    input int ftype,
    input int idr,
    input int sps_pps,
    input int slice_h,
    input int dbf_idc,
    input int alpha,
    input int beta,
    input int poc,
    input int idr_pic_id,
    input int qp_ovr,
    input int qp,
    input int fme_on
  );
  import "DPI-C" function string fvm_dpi_error();
  import "DPI-C" function int fvm_dpi_stream_size(input int ch);
  import "DPI-C" function int fvm_dpi_stream_byte(
    input int ch,
    input int i
  );
  import "DPI-C" function int fvm_dpi_ring_byte(
    input int ch,
    input int offset
  );
  import "DPI-C" function int fvm_dpi_ring_wp(input int ch);
  import "DPI-C" function int fvm_dpi_recon(
    input int ch,
    input int plane,
    input int x,
    input int y,
    input int filtered
  );
  import "DPI-C" function int fvm_dpi_col_word(
    input int ch,
    input int a,
    input int w
  );
  import "DPI-C" function int fvm_dpi_frame_mbs(input int ch);
  import "DPI-C" function int fvm_dpi_mb(
    input int ch,
    input int a,
    input int field,
    input int idx
  );
  import "DPI-C" function int fvm_dpi_row(
    input int ch,
    input int row,
    input int field
  );
  import "DPI-C" function int fvm_dpi_row_bit(
    input int ch,
    input int row,
    input int n
  );
  import "DPI-C" function int fvm_dpi_row_slot_byte(
    input int ch,
    input int row,
    input int offset,
    input int tag,
    input int seq
  );
  import "DPI-C" function int fvm_dpi_slices(input int ch);
  import "DPI-C" function int fvm_dpi_slice(
    input int ch,
    input int k,
    input int field
  );
  import "DPI-C" function int fvm_dpi_belt_top(
    input int ch,
    input int list,
    input int row
  );
  import "DPI-C" function int fvm_dpi_d16(
    input int ch,
    input int list,
    input int group
  );
  import "DPI-C" function int fvm_dpi_group_pos(
    input int x,
    input int r,
    input int rows,
    input int width,
    input int skew
  );

  // Function-level entries.
  import "DPI-C" function int fvm_dpi_lambda(input int qp);
  import "DPI-C" function int fvm_dpi_mv_cost(
    input int qp,
    input int mvx,
    input int mvy,
    input int pmvx,
    input int pmvy
  );
  import "DPI-C" function int fvm_dpi_sub6(input bit [127:0] px);
  import "DPI-C" function int fvm_dpi_satd4(
    input bit [127:0] src,
    input bit [127:0] pred
  );
  import "DPI-C" function void fvm_dpi_tq4x4(
    input  bit [127:0] src,
    input  bit [127:0] pred,
    input  int         qp,
    input  int         intra,
    output bit [255:0] levels,
    output bit [127:0] recon
  );
  import "DPI-C" function int fvm_dpi_cavlc_block(
    input  bit [ 255:0] coeffs,
    input  int          max_num,
    input  int          nc,
    output bit [1023:0] bits,
    output int          total_coeff
  );
  import "DPI-C" function void fvm_dpi_lpt_dct8(
    input  bit [1023:0] res,
    output bit [ 255:0] coef
  );
  import "DPI-C" function int fvm_dpi_me_ref_size(
    input int list,
    input int width,
    input int height
  );
  import "DPI-C" function int fvm_dpi_me_ref_pixel(
    input int list,
    input int x,
    input int y,
    input int v
  );
  import "DPI-C" function int fvm_dpi_me_cur_pixel(
    input int x,
    input int y,
    input int v
  );
  import "DPI-C" function int fvm_dpi_me_run(
    input int bframe,
    input int mbx,
    input int mby,
    input int qp,
    input int level_idc,
    input int pmv0x,
    input int pmv0y,
    input int pmv1x,
    input int pmv1y,
    input int bt0,
    input int bt1,
    input int fme_on
  );
  import "DPI-C" function int fvm_dpi_me_get(
    input int field,
    input int l,
    input int p,
    input int k
  );

endpackage
