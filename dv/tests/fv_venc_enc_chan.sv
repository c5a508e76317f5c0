// fv_venc_enc_chan: one channel of the top-level encoding tests: its set-up (the registers of
// doc/registers.rst written as the bring-up sequence of doc/integration.rst, step 5, and the same
// values handed to the reference model), its frames (placed in the memory model by the frame
// producer, coded by the model, their descriptors written into the ring) and the software side
// of its two rings: the doorbell, the consumption of the bitstream ring at each SLICE_DONE and
// the completion of descriptors at FRAME_DONE, FRAME_ERR and DESC_EMPTY, where the scoreboard
// checks the status area and the tiled reconstruction. Expected values come from the model and
// the specification only. Memory plan: one 16 MB region per channel (descriptor ring, sources,
// reconstructions, colocated data, staging, save area, bitstream ring at fixed offsets); frames
// up to 128 MBs with a source footprint up to 128 KB. A frame may be planned to fail (outcome of
// add_frame: BUS_ERROR, ABORTED, or NEED_IDR without a model encode); FRAME_ERR and ABORT_DONE
// are then accepted. With lockstep set the doorbell hands the frames to hardware one at a time,
// each after the previous one has completed, so that a test can change the memory model's error
// windows between frames (hooks before_submit, frame_done and published, empty here). With
// hold_doorbell set submit() rings no doorbell: the test rings it for every frame
// (ring_held_doorbell) or hands the frames over one doorbell each (ring_next).
class fv_venc_enc_chan #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  // Offsets inside the channel's region
  localparam addr_t RegionBase = 64'h01_0000_0000;
  localparam addr_t RegionSpan = 64'h0100_0000;
  localparam addr_t OfsDesc = 64'h0;
  localparam addr_t OfsSrc = 64'h10_0000;
  localparam addr_t SrcSpan = 64'h2_0000;
  localparam addr_t OfsRec = 64'h40_0000;
  localparam addr_t RecSpan = 64'h1_0000;
  localparam addr_t RecChromaOfs = 64'h8000;
  localparam addr_t OfsCol = 64'h60_0000;
  localparam addr_t ColSpan = 64'h1000;
  localparam addr_t OfsStg = 64'h80_0000;
  localparam addr_t OfsSave = 64'hC0_0000;
  localparam addr_t OfsRing = 64'hE0_0000;
  localparam int MaxFrameMbs = 128;
  localparam int MaxRingBytes = 1 << 20;

  env_t env;
  fv_env_pkg::fv_env_scoreboard sb;
  fv_env_pkg::fv_env_producer prod;
  fv_env_pkg::fv_env_cov cov;
  int ch;
  addr_t region;
  // Channel registers (doc/registers.rst); the model takes the same values
  bit is_rt;
  int ch_slice_h;  // CH_STREAM.SLICE_H
  int level_idc;
  int cqpo;  // CH_STREAM.CHROMA_QP_OFS
  int rc_mode;
  int qp_i;
  int qp_p;
  int qp_b;
  int qp_min;
  int qp_max;
  int dqp_row;
  int tgt_i;
  int tgt_p;
  int tgt_b;
  int gain;
  bit [3:0] qos;
  int reg_rate;  // CH_REG_RATE (0: regulator off)
  int reg_depth;  // CH_REG_DEPTH, written before CH_REG_RATE when not negative
  int desc_n;  // CH_DESC_SIZE
  int quantum;  // CH_WRR_WEIGHT.QUANTUM
  int slot_cnt;  // CH_STG_SLOT_CNT
  int slot_size;  // CH_STG_SLOT_SIZE, bytes
  int bs_size;  // CH_BS_SIZE, bytes
  int widest_mb;  // W_mb of the widest frame (staging, save area)
  // Frames in coding order
  fv_env_pkg::fv_env_desc descs[$];
  int desc_idx[$];
  int frame_mbs[$];
  int frame_type[$];
  int frame_l0[$];  // coding-order index of the L0 reference (-1: none)
  // Software state
  int tail;
  int n_done;
  int rd_ptr;
  int n_publish;
  int n_stall;
  bit hold_rd;  // software leaves the ring unread (CH_BS_RD_PTR not moved) while set
  longint doorbell_cycle;
  longint done_cycle[$];
  longint unsigned t_start[$];
  longint unsigned t_end[$];
  longint unsigned ref_reg[$];  // CH_REF_BYTES read after each frame
  int errors_model;
  // Planned outcomes and lock-step submission
  int exp_code[$];  // FSTAT code each frame must end with
  bit lockstep;
  bit vary_idr_id;  // IDR_PIC_ID differs between IDR frames (consecutive IDRs in the stream)
  int n_sub;  // frames handed to hardware by the doorbell
  int n_first;  // without lockstep: frames of the first doorbell (0: all)
  bit hold_doorbell;  // submit() rings no doorbell: the test hands each frame over (ring_next)
  longint ring_cycle[$];  // core cycle at which each ring_next doorbell write completed
  bit abort_wait;  // CH_ABORT written, ABORT_DONE not yet serviced
  bit enable_next;  // CH_CTRL.EN to be set again before the next doorbell (after an abort)
  int n_abort_done;
  int n_frame_err;  // FRAME_ERR causes serviced
  int n_err_done;  // frames completed with an expected error code other than ABORTED
  // What the model's decisions of the channel's frames contain (conditions of the tests)
  int n_qp_change;  // later slice rows whose mb_qp_delta is not 0
  int n_skip_merge;  // skip runs joined across two rows of a slice
  int n_ipcm;
  int n_p_inter;  // P_L0 MBs (16x16, 16x8, 8x16, 8x8)
  int n_p_skip;
  int n_intra_p;  // intra MBs in P frames
  int n_b_skip;  // B_Skip MBs
  int n_b_direct;  // B_Direct_16x16 MBs
  int n_b_inter;  // B MBs with coded partitions (16x16, 16x8, 8x16, 8x8)
  int n_b_bi;  // of those, partitions predicted from both lists
  int n_intra_b;  // intra MBs in B frames
  int n_b_pt[4];  // coded B MBs by partition type (FV_PT_*: 16x16, 16x8, 8x16, 8x8)
  int n_clamp[string];  // clamped centers by cause and side
  // Belt tops of the model (doc/belt.rst): luma rows per frame, list and MB row, key
  // (frame * 2 + list) * 256 + row; groups whose d16 is not 0 (P and B lists)
  int exp_bt[int];
  int n_d16_nonzero;
  // Group-start events of sch to rfc (fv_venc_enc_test.grp_event): the frame they belong to and
  // the belt tops compared with the model
  int grp_frame;
  int n_bt_checked;

  function new(env_t env_h, fv_env_pkg::fv_env_scoreboard sb_h, fv_env_pkg::fv_env_producer prod_h,
               fv_env_pkg::fv_env_cov cov_h, int channel, bit real_time);
    env           = env_h;
    sb            = sb_h;
    prod          = prod_h;
    cov           = cov_h;
    ch            = channel;
    is_rt         = real_time;
    region        = RegionBase + addr_t'(ch) * RegionSpan;
    ch_slice_h    = fv_env_pkg::FV_DSC_SLICE_ROW;
    level_idc     = 40;
    cqpo          = 0;
    rc_mode       = 0;
    qp_i          = 28;
    qp_p          = 30;
    qp_b          = 32;
    qp_min        = 0;
    qp_max        = 51;
    dqp_row       = 2;
    tgt_i         = 0;
    tgt_p         = 0;
    tgt_b         = 0;
    gain          = 0;
    qos           = 4'($urandom);
    desc_n        = 8;
    quantum       = 1;
    slot_cnt      = 8;
    slot_size     = 0;
    bs_size       = 64 * 1024;
    widest_mb     = 1;
    tail          = 0;
    n_done        = 0;
    rd_ptr        = 0;
    n_publish     = 0;
    n_stall       = 0;
    hold_rd       = 1'b0;
    errors_model  = 0;
    n_qp_change   = 0;
    n_skip_merge  = 0;
    n_ipcm        = 0;
    n_p_inter     = 0;
    n_p_skip      = 0;
    n_intra_p     = 0;
    n_b_skip      = 0;
    n_b_direct    = 0;
    n_b_inter     = 0;
    n_b_bi        = 0;
    n_intra_b     = 0;
    n_b_pt        = '{default: 0};
    n_d16_nonzero = 0;
    grp_frame     = -1;
    n_bt_checked  = 0;
    reg_rate      = 0;
    reg_depth     = -1;
    lockstep      = 1'b0;
    vary_idr_id   = 1'b0;
    n_sub         = 0;
    n_first       = 0;
    hold_doorbell = 1'b0;
    abort_wait    = 1'b0;
    enable_next   = 1'b0;
    n_abort_done  = 0;
    n_frame_err   = 0;
    n_err_done    = 0;
  endfunction

  // Hooks of lock-step tests: before frame k is handed to hardware; after frame k has completed
  // (status word STAT0 of its descriptor at da); after each publication of CH_BS_WR_PTR.
  virtual task automatic before_submit(int k);
  endtask

  virtual task automatic frame_done(int k, bit [31:0] stat0, addr_t da);
  endtask

  virtual task automatic published();
  endtask

  function void count_clamp(string what);
    if (!n_clamp.exists(what)) n_clamp[what] = 0;
    n_clamp[what]++;
  endfunction

  // One component of a search center (doc/algorithms-me.rst, search center): clamped when the
  // center differs from the rounded predictor; by the frame when it equals a frame bound, else
  // by the belt (or the level). lo_name and hi_name name the sides.
  function void center_component(int ctr, int pmv, int frame_lo, int frame_hi, string lo_name,
                                 string hi_name);
    int    g = (pmv + 8) >>> 4;
    string cause = "belt ";
    if (ctr == g) return;
    if (ctr == frame_lo || ctr == frame_hi) cause = "frame ";
    count_clamp({cause, ctr > g ? lo_name : hi_name});
  endfunction

  function int row_field(int row, int field);
    return fvm_dpi_pkg::fvm_dpi_row(ch, row, field);
  endfunction

  function int mb_field(int a, int field, int idx);
    return fvm_dpi_pkg::fvm_dpi_mb(ch, a, field, idx);
  endfunction

  // Statistics of the frame the model has just coded (its rows and MBs).
  function void frame_stats(fv_env_pkg::fv_env_desc d);
    int w_mb = d.w_mb();
    int h_mb = d.h_mb();
    int qp_now;
    int qp_up;
    int trail_up;
    int all_skip_up;
    for (int r = 1; r < h_mb; r++) begin
      if (row_field(r, fvm_dpi_pkg::FVM_ROW_FIRST) != 0) continue;
      qp_now      = row_field(r, fvm_dpi_pkg::FVM_ROW_QP);
      qp_up       = row_field(r - 1, fvm_dpi_pkg::FVM_ROW_QP);
      trail_up    = row_field(r - 1, fvm_dpi_pkg::FVM_ROW_TRAIL);
      all_skip_up = row_field(r - 1, fvm_dpi_pkg::FVM_ROW_ALL_SKIP);
      if (row_field(r, fvm_dpi_pkg::FVM_ROW_CARRIER) == 1 && qp_now != qp_up) n_qp_change++;
      // The skipped MBs at the end of row r - 1 join the first skip run of row r (pend of
      // doc/formats.rst, joining rows; a later row's carrier is never skipped)
      if (trail_up > 0 || all_skip_up == 1) n_skip_merge++;
    end
    for (int a = 0; a < w_mb * h_mb; a++) begin
      int x0 = 16 * (a % w_mb);
      int y0 = 16 * (a / w_mb);
      if (mb_field(a, fvm_dpi_pkg::FVM_MBF_MBK, 0) == int'(fv_env_pkg::FV_MBK_IPCM)) n_ipcm++;
      if (d.ftype == fv_env_pkg::FV_DSC_TYPE_B) begin
        case (mb_field(
          a, fvm_dpi_pkg::FVM_MBF_MBK, 0
        ))
          int'(fv_env_pkg::FV_MBK_B_SKIP):   n_b_skip++;
          int'(fv_env_pkg::FV_MBK_B_DIRECT): n_b_direct++;
          int'(fv_env_pkg::FV_MBK_B_INTER): begin
            n_b_inter++;
            n_b_pt[mb_field(a, fvm_dpi_pkg::FVM_MBF_PT, 0)&3]++;
            // Partition directions of the syntax (PredDir of the model: 2 is bi-predicted)
            for (int k = 0; k < 2; k++) if (mb_field(a, fvm_dpi_pkg::FVM_MBF_PD, k) == 2) n_b_bi++;
          end
          default:                           n_intra_b++;
        endcase
      end
      if (d.ftype != fv_env_pkg::FV_DSC_TYPE_P) continue;
      case (mb_field(
        a, fvm_dpi_pkg::FVM_MBF_MBK, 0
      ))
        int'(fv_env_pkg::FV_MBK_P_INTER): n_p_inter++;
        int'(fv_env_pkg::FV_MBK_P_SKIP):  n_p_skip++;
        default:                          n_intra_p++;
      endcase
      center_component(mb_field(a, fvm_dpi_pkg::FVM_MBF_CTRX, 0), mb_field(
                       a, fvm_dpi_pkg::FVM_MBF_PMVX, 0), (-x0 - 16 + 3) >>> 2,
                       (16 * w_mb - x0) >>> 2, "left", "right");
      center_component(mb_field(a, fvm_dpi_pkg::FVM_MBF_CTRY, 0), mb_field(
                       a, fvm_dpi_pkg::FVM_MBF_PMVY, 0), (-y0 - 16 + 3) >>> 2,
                       (16 * h_mb - y0) >>> 2, "top", "bottom");
    end
  endfunction

  function string stats_string();
    string s = $sformatf(
      "%0d later slice rows with a QP change, %0d skip runs across rows, %0d I_PCM MBs, %s%s",
      n_qp_change,
      n_skip_merge,
      n_ipcm,
      $sformatf(
        "P frames: %0d inter, %0d skipped, %0d intra MBs", n_p_inter, n_p_skip, n_intra_p
      ),
      $sformatf(
        ", B frames: %0d skipped, %0d direct, %0d inter (%0d bi-predicted partitions), %s",
        n_b_skip,
        n_b_direct,
        n_b_inter,
        n_b_bi,
        $sformatf(
          "%0d intra MBs; B partitions 16x16 %0d, 16x8 %0d, 8x16 %0d, 8x8 %0d",
          n_intra_b,
          n_b_pt[0],
          n_b_pt[1],
          n_b_pt[2],
          n_b_pt[3]
        )
      )
    );
    foreach (n_clamp[k]) s = {s, $sformatf(", %0d centers clamped by the %s", n_clamp[k], k)};
    return s;
  endfunction

  function string tag();
    return $sformatf("channel %0d", ch);
  endfunction

  function bit [31:0] ca(string reg_name);
    return env.ca(reg_name, unsigned'(ch));
  endfunction

  // The channel's rate-control and stream parameters into the model (resets its state); call
  // before the first frame is coded.
  function void model_setup();
    if (fvm_dpi_pkg::fvm_dpi_channel(
        ch,
        level_idc,
        cqpo,
        rc_mode,
        qp_i,
        qp_p,
        qp_b,
        qp_min,
        qp_max,
        dqp_row,
        tgt_i,
        tgt_p,
        tgt_b,
        gain,
        2
      ) != 0) begin
      env.fail({tag(), ": model channel set-up"});
    end
    prod.set_ring(ch, region + OfsDesc, desc_n);
  endfunction

  // Source planes of frame i (coding order) of a layout placed by the caller.
  function addr_t src_base(int i);
    return region + OfsSrc + addr_t'(i) * SrcSpan;
  endfunction

  // Slot size of doc/integration.rst (memory requirements): BODY + 401 W_mb + 16 bytes rounded
  // up to 256, BODY = 32 + 4 PCMCAP, PCMCAP = 4 ceil(W_mb / 4) (doc/formats.rst, row staging).
  static function int slot_bytes(int w_mb);
    int pcmcap = 4 * ((w_mb + 3) / 4);
    int body = 32 + 4 * pcmcap;
    return ((body + 401 * w_mb + 16 + 255) / 256) * 256;
  endfunction

  // Places frame f with layout lay as frame number descs.size() of the channel, codes it with
  // the model and records the expectation. ftype, idr: frame type; slice_h: descriptor SLICE_H
  // (FV_DSC_SLICE_DEFAULT takes ch_slice_h); qp_ovr, qp: descriptor QP; dbf_idc, alpha, beta:
  // deblocking; poc: the descriptor's POC (display order; -1 takes twice the coding-order
  // index). The L0 reference of a P frame is the previous I or P frame of the channel; a B frame
  // takes the last two I or P frames in coding order, the earlier as L0 and the later as L1 (the
  // model's references), or, with a single earlier I or P frame, that picture as L0 and L1.
  // Returns 0 on success.
  function int add_frame(fv_env_pkg::fv_env_frame f, fv_env_pkg::fv_env_layout lay, int ftype,
                         bit idr, int slice_h, bit qp_ovr = 1'b0, int qp = 0, int dbf_idc = 0,
                         int alpha = 0, int beta = 0, int poc = -1,
                         int outcome = fv_regs_pkg::FV_FSTAT_OK);
    fv_env_pkg::fv_env_desc d;
    int                     i = descs.size();
    string                  why;
    int                     rc;
    int                     eff_h;
    int                     n_ref;
    int                     l0_idx = -1;
    addr_t                  src_end;
    // The source must lie in the channel's source area (src_base(i) does for i < 24; a frame
    // placed beyond it would overwrite, and be overwritten by, the reconstructions)
    src_end = lay.src_y + addr_t'(lay.footprint());
    if (lay.src_y < region + OfsSrc || src_end > region + OfsRec) begin
      env.fail($sformatf("%s frame %0d: source outside the channel's source area", tag(), i));
      return -1;
    end
    why = lay.check(int'(env.cfg.max_width), int'(env.cfg.max_height));
    if (why != "") begin
      env.fail($sformatf("%s frame %0d: source layout: %s", tag(), i, why));
      return -1;
    end
    if (lay.footprint() > SrcSpan || lay.w_mb() * lay.h_mb() > MaxFrameMbs) begin
      env.fail($sformatf("%s frame %0d: frame too large for the memory plan", tag(), i));
      return -1;
    end
    prod.place(f, lay);
    if (outcome != fv_regs_pkg::FV_FSTAT_NEED_IDR && prod.load_model(ch, lay) != 0) begin
      env.fail($sformatf("%s frame %0d: model source load", tag(), i));
      return -1;
    end
    d            = new();
    d.ftype      = ftype;
    d.idr        = idr;
    d.sps_pps    = idr;
    d.poc        = poc < 0 ? 2 * i : poc;
    d.idr_pic_id = vary_idr_id ? (ch + 8 * i) % 65536 : ch;
    d.slice_h    = slice_h;
    d.qp_ovr     = qp_ovr;
    d.qp         = qp;
    d.dbf_idc    = dbf_idc;
    d.alpha      = alpha;
    d.beta       = beta;
    d.set_source(lay);
    d.rec_y   = region + OfsRec + addr_t'(i) * RecSpan;
    d.rec_c   = d.rec_y + RecChromaOfs;
    d.rec_col = region + OfsCol + addr_t'(i) * ColSpan;
    n_ref     = 0;
    for (int k = i - 1; k >= 0 && n_ref < 2; k--) begin
      if (descs[k].ftype == fv_env_pkg::FV_DSC_TYPE_B) continue;
      if (n_ref == 0 && ftype == fv_env_pkg::FV_DSC_TYPE_B) begin
        d.l1_y   = descs[k].rec_y;
        d.l1_c   = descs[k].rec_c;
        d.l1_col = descs[k].rec_col;
      end else if (d.l0_y == 0) begin
        d.l0_y   = descs[k].rec_y;
        d.l0_c   = descs[k].rec_c;
        d.l0_col = descs[k].rec_col;
        l0_idx   = k;
      end
      n_ref++;
    end
    // A B frame with a single earlier I or P frame names that picture in both lists
    if (ftype == fv_env_pkg::FV_DSC_TYPE_B && n_ref == 1) begin
      d.l0_y   = d.l1_y;
      d.l0_c   = d.l1_c;
      d.l0_col = d.l1_col;
      for (int k = i - 1; k >= 0; k--)
      if (descs[k].ftype != fv_env_pkg::FV_DSC_TYPE_B) begin
        l0_idx = k;
        break;
      end
    end
    if (is_rt) d.deadline = 32'hFFFF_FFFF;  // rewritten from TIMER.TICK before the doorbell
    if (outcome == fv_regs_pkg::FV_FSTAT_NEED_IDR) begin
      // Nothing coded: the model does not see the frame
      sb.expect_none(ch, d, outcome);
      descs.push_back(d);
      frame_mbs.push_back(d.w_mb() * d.h_mb());
      frame_type.push_back(ftype);
      frame_l0.push_back(l0_idx);
      exp_code.push_back(outcome);
      return 0;
    end
    rc = d.model_encode(ch, 1'b1, ch_slice_h);
    if (rc != 0) begin
      env.fail($sformatf("%s frame %0d: model: %s", tag(), i, fvm_dpi_pkg::fvm_dpi_error()));
      errors_model++;
      return -1;
    end
    eff_h = slice_h == fv_env_pkg::FV_DSC_SLICE_DEFAULT ? ch_slice_h : slice_h;
    sb.expect_frame(ch, d, outcome);
    if (outcome == fv_regs_pkg::FV_FSTAT_OK) cov.sample_frame(ch, ftype, eff_h);
    frame_stats(d);
    belt_record(i, d);
    exp_code.push_back(outcome);
    descs.push_back(d);
    frame_mbs.push_back(d.w_mb() * d.h_mb());
    frame_type.push_back(ftype);
    frame_l0.push_back(l0_idx);
    if (d.w_mb() > widest_mb) widest_mb = d.w_mb();
    // A monitor window per reconstruction buffer: its reads are the luma reference reads of
    // the frame that uses it as L0.
    env.mem.monitor.add_window($sformatf("ch%0d_rec%0d", ch, i), d.rec_y,
                               d.rec_y + addr_t'(256 * d.w_mb() * d.h_mb()) - 1);
    return 0;
  endfunction

  // The model's belt tops of frame i (just coded) per list and MB row, and its nonzero d16.
  function void belt_record(int i, fv_env_pkg::fv_env_desc d);
    int nl = d.ftype == fv_env_pkg::FV_DSC_TYPE_B ? 2 : int'(d.ftype == fv_env_pkg::FV_DSC_TYPE_P);
    for (int l = 0; l < nl; l++) begin
      for (int r = 0; r < d.h_mb(); r++)
      exp_bt[(i*2+l)*256+r] = fvm_dpi_pkg::fvm_dpi_belt_top(ch, l, r);
      for (int g = 0; fvm_dpi_pkg::fvm_dpi_d16(ch, l, g) != fvm_dpi_pkg::FVM_NONE; g++)
      if (fvm_dpi_pkg::fvm_dpi_d16(ch, l, g) != 0) n_d16_nonzero++;
    end
  endfunction

  // One group-start event of sch to rfc (doc/sched.rst, group start): frmf, the first group of a
  // frame, moves to the channel's next frame of type ft in coding order; each belt top
  // (bt, MB rows) of the lists the frame uses must equal the model's for every MB row the event
  // starts (the group's rows, or row gy0 + rrow in rows-in-turn order).
  function void grp_event(bit frmf, int ft, int gy0, int rows, bit rit, int rrow, int bt0, int bt1);
    int nl = ft == fv_env_pkg::FV_DSC_TYPE_B ? 2 : int'(ft == fv_env_pkg::FV_DSC_TYPE_P);
    int bt[2] = '{bt0, bt1};
    if (frmf) begin
      int k = grp_frame + 1;
      while (k < frame_type.size() && frame_type[k] != ft) k++;
      grp_frame = k;
    end
    if (grp_frame < 0 || grp_frame >= frame_type.size() || frame_type[grp_frame] != ft) begin
      env.fail(
        $sformatf(
        "%s: group-start event (type %0d, row %0d) outside the frames planned", tag(), ft, gy0));
      return;
    end
    for (int l = 0; l < nl; l++) begin
      for (int r = rit ? gy0 + rrow : gy0; r < (rit ? gy0 + rrow + 1 : gy0 + rows); r++) begin
        int key = (grp_frame * 2 + l) * 256 + r;
        if (!exp_bt.exists(key)) begin
          env.fail($sformatf(
                   "%s frame %0d: group start of MB row %0d outside the frame", tag(), grp_frame, r
                   ));
          return;
        end
        if (16 * bt[l] != exp_bt[key])
          env.fail($sformatf(
                   "%s frame %0d list %0d MB row %0d: belt top %0d luma rows, model %0d",
                   tag(),
                   grp_frame,
                   l,
                   r,
                   16 * bt[l],
                   exp_bt[key]
                   ));
        n_bt_checked++;
      end
    end
  endfunction

  // Bytes of the largest slice of the expected stream (a ring must be larger).
  function int largest_slice();
    fv_env_pkg::fv_env_sb_chan c = sb.chan(ch);
    int                        prev = 0;
    int                        m = 0;
    foreach (c.slice_end[k]) begin
      if (c.slice_end[k] - prev > m) m = c.slice_end[k] - prev;
      prev = c.slice_end[k];
    end
    return m;
  endfunction

  // Registers of the channel while it is disabled, then CH_CTRL.EN (doc/integration.rst,
  // bring-up step 5). The rings' pointers start at 0 (CH_DESC_SIZE and CH_BS_SIZE written).
  task automatic setup();
    bit [39:0] a;
    bit [31:0] v;
    if (slot_size == 0) slot_size = slot_bytes(widest_mb);
    if (bs_size % 256 != 0 || bs_size <= 0 || bs_size > MaxRingBytes)
      env.fail($sformatf("%s: bitstream ring of %0d bytes outside the memory plan", tag(), bs_size
               ));
    if (descs.size() + 1 > desc_n)
      env.fail($sformatf(
               "%s: %0d frames do not fit a ring of %0d descriptors", tag(), descs.size(), desc_n));
    env.wr_ok(ca("CH_CLASS"), 32'(is_rt), "setup: class");
    env.wr_ok(ca("CH_DL_POLICY"), 32'd0, "setup: late frames coded");
    env.wr_ok(ca("CH_WRR_WEIGHT"), unsigned'(quantum), "setup: WRR quantum");
    env.wr_ok(ca("CH_QOS"), 32'(qos), "setup: QoS");
    a = 40'(region + OfsDesc);
    env.wr_ok(ca("CH_DESC_BASE_LO"), a[31:0], "setup: descriptor ring");
    env.wr_ok(ca("CH_DESC_BASE_HI"), 32'(a[39:32]), "setup: descriptor ring");
    env.wr_ok(ca("CH_DESC_SIZE"), unsigned'(desc_n), "setup: descriptor ring size");
    a = 40'(region + OfsStg);
    env.wr_ok(ca("CH_STG_BASE_LO"), a[31:0], "setup: staging");
    env.wr_ok(ca("CH_STG_BASE_HI"), 32'(a[39:32]), "setup: staging");
    env.wr_ok(ca("CH_STG_SLOT_SIZE"), unsigned'(slot_size), "setup: slot size");
    env.wr_ok(ca("CH_STG_SLOT_CNT"), unsigned'(slot_cnt), "setup: slot count");
    a = 40'(region + OfsSave);
    env.wr_ok(ca("CH_SAVE_BASE_LO"), a[31:0], "setup: save area");
    env.wr_ok(ca("CH_SAVE_BASE_HI"), 32'(a[39:32]), "setup: save area");
    a = 40'(region + OfsRing);
    env.wr_ok(ca("CH_BS_BASE_LO"), a[31:0], "setup: bitstream ring");
    env.wr_ok(ca("CH_BS_BASE_HI"), 32'(a[39:32]), "setup: bitstream ring");
    env.wr_ok(ca("CH_BS_SIZE"), unsigned'(bs_size), "setup: bitstream ring size");
    v = unsigned'(level_idc) | ((unsigned'(cqpo) & 32'h1F) << env.rm.lsb("CH_STREAM.CHROMA_QP_OFS"))
      | (unsigned'(ch_slice_h) << env.rm.lsb("CH_STREAM.SLICE_H"));
    env.wr_ok(ca("CH_STREAM"), v, "setup: stream parameters");
    if (reg_depth >= 0) env.wr_ok(ca("CH_REG_DEPTH"), unsigned'(reg_depth), "setup: bucket depth");
    env.wr_ok(ca("CH_REG_RATE"), unsigned'(reg_rate), "setup: regulator rate");
    env.wr_ok(ca("CH_RC_MODE"), unsigned'(rc_mode), "setup: rate control mode");
    v = unsigned'(qp_i) | (unsigned'(qp_p) << env.rm.lsb("CH_RC_QP.QP_P")) |
      (unsigned'(qp_b) << env.rm.lsb("CH_RC_QP.QP_B"));
    env.wr_ok(ca("CH_RC_QP"), v, "setup: nominal QPs");
    v = unsigned'(qp_min) | (unsigned'(qp_max) << env.rm.lsb("CH_RC_QP_LIMIT.QP_MAX")) |
      (unsigned'(dqp_row) << env.rm.lsb("CH_RC_QP_LIMIT.DQP_ROW"));
    env.wr_ok(ca("CH_RC_QP_LIMIT"), v, "setup: QP limits");
    env.wr_ok(ca("CH_RC_TGT_MB_I"), unsigned'(tgt_i), "setup: I target");
    env.wr_ok(ca("CH_RC_TGT_MB_P"), unsigned'(tgt_p), "setup: P target");
    env.wr_ok(ca("CH_RC_TGT_MB_B"), unsigned'(tgt_b), "setup: B target");
    env.wr_ok(ca("CH_RC_GAIN"), unsigned'(gain), "setup: gain");
    env.wr_ok(ca("CH_INT_STATUS"), 32'h3F, "setup: clear causes");
    env.wr_ok(ca("CH_INT_ENABLE"), 32'h3F, "setup: enable every cause");
    env.wr_ok(ca("CH_CTRL"), 32'h1, "setup: CH_CTRL.EN");
    sb.set_ring(ch, region + OfsRing, bs_size, 0);
    tail   = 0;
    rd_ptr = 0;
  endtask

  // Real-time deadlines from the timer, the descriptors into the ring, one doorbell.
  task automatic submit();
    bit [31:0] tick;
    if (is_rt) begin
      env.rd_ok(env.ga("TIMER"), tick);
      foreach (descs[i]) descs[i].deadline = tick + 32'h1000_0000 + unsigned'(i) * 32'h1000;
    end
    foreach (descs[i]) begin
      int k = prod.push_desc(ch, descs[i], tail);
      if (k < 0) begin
        env.fail($sformatf("%s: descriptor ring full at frame %0d", tag(), i));
        return;
      end
      desc_idx.push_back(k);
    end
    doorbell_cycle = env.vif.core_cycle;
    if (hold_doorbell) return;
    if (lockstep) begin
      next_submit();
      return;
    end
    if (n_first > 0 && n_first < descs.size()) begin
      n_sub = n_first;
      env.wr_ok(ca("CH_DESC_HEAD"), unsigned'((desc_idx[n_first-1] + 1) % desc_n),
                "doorbell, first frames");
      return;
    end
    n_sub = descs.size();
    env.wr_ok(ca("CH_DESC_HEAD"), unsigned'(prod.desc_head[ch]), "doorbell");
  endtask

  // The doorbell that submit() left to the test (hold_doorbell): every frame of the channel.
  task automatic ring_held_doorbell();
    hold_doorbell  = 1'b0;
    doorbell_cycle = env.vif.core_cycle;
    n_sub          = descs.size();
    env.wr_ok(ca("CH_DESC_HEAD"), unsigned'(prod.desc_head[ch]), "doorbell held by the test");
  endtask

  // Lock-step: the next frame to hardware once every frame handed over has completed and no
  // abort is being drained (after one, CH_CTRL.EN is set again first: doc/registers.rst, abort
  // sequence, step 4).
  task automatic next_submit();
    if (!lockstep || abort_wait || n_sub >= descs.size() || n_done < n_sub) return;
    before_submit(n_sub);
    if (enable_next) begin
      env.wr_ok(ca("CH_CTRL"), 32'h1, "CH_CTRL.EN after the abort");
      enable_next = 1'b0;
    end
    env.wr_ok(ca("CH_DESC_HEAD"), unsigned'((desc_idx[n_sub] + 1) % desc_n), "doorbell, one frame");
    n_sub++;
  endtask

  // The next frame to hardware by one doorbell write (tests that set hold_doorbell); the core
  // cycle at the end of the APB write is recorded.
  task automatic ring_next();
    if (n_sub >= descs.size()) begin
      env.fail($sformatf("%s: doorbell with no frame left to hand over", tag()));
      return;
    end
    env.wr_ok(ca("CH_DESC_HEAD"), unsigned'((desc_idx[n_sub] + 1) % desc_n), "doorbell, one frame");
    ring_cycle.push_back(env.vif.core_cycle);
    n_sub++;
  endtask

  // Bitstream ring: the bytes up to CH_BS_WR_PTR to the scoreboard, then CH_BS_RD_PTR (nothing
  // while hold_rd is set).
  task automatic consume();
    bit [31:0] v;
    int        wp;
    if (hold_rd) return;
    env.rd_ok(ca("CH_BS_WR_PTR"), v);
    wp = int'(v[27:0]);
    if (v[31:28] != 0) env.fail($sformatf("%s: CH_BS_WR_PTR 0x%08h, reserved bits set", tag(), v));
    if (wp == rd_ptr) return;
    void'(sb.publish(ch, wp));
    n_publish++;
    rd_ptr = wp;
    env.wr_ok(ca("CH_BS_RD_PTR"), unsigned'(wp), "bitstream ring consumed");
    published();
  endtask

  static function bit [31:0] word_at(fv_axi_pkg::fv_axi_mem_store mem, addr_t a);
    return fv_env_pkg::fv_env_scoreboard::word_at(mem, a);
  endfunction

  // Descriptors that CH_DESC_TAIL has passed: status area and reconstruction checked by the
  // scoreboard; T_START, T_END and CH_REF_BYTES recorded.
  task automatic complete();
    bit [31:0] v;
    int        new_tail;
    int        moved;
    env.rd_ok(ca("CH_DESC_TAIL"), v);
    new_tail = int'(v[15:0]);
    if (new_tail >= desc_n) begin
      env.fail($sformatf(
               "%s: CH_DESC_TAIL %0d at or above the ring size %0d", tag(), new_tail, desc_n));
      return;
    end
    moved = (new_tail - tail + desc_n) % desc_n;
    if (n_done + moved > descs.size()) begin
      env.fail($sformatf(
               "%s: CH_DESC_TAIL %0d passes %0d descriptors, %0d were pending",
               tag(),
               new_tail,
               moved,
               descs.size() - n_done
               ));
      return;
    end
    for (int k = 0; k < moved; k++) begin
      fv_env_pkg::fv_env_desc        d = descs[n_done];
      addr_t                         da = prod.desc_addr(ch, desc_idx[n_done]);
      bit                     [31:0] stat0;
      addr_t                         t0;
      addr_t                         t1;
      sb.check_frame(ch, d, da, desc_idx[n_done]);
      stat0 = word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT0_OFS));
      t0    = da + addr_t'(fv_env_pkg::FV_DSC_T_START_OFS);
      t1    = da + addr_t'(fv_env_pkg::FV_DSC_T_END_OFS);
      t_start.push_back(64'(word_at(env.mem.store, t0)));
      t_end.push_back(64'(word_at(env.mem.store, t1)));
      done_cycle.push_back(env.vif.core_cycle);
      if (exp_code[n_done] != fv_regs_pkg::FV_FSTAT_OK &&
          exp_code[n_done] != fv_regs_pkg::FV_FSTAT_ABORTED)
        n_err_done++;
      frame_done(n_done, stat0, da);
      env.note($sformatf(
               "%s: frame %0d (descriptor %0d) completed, STAT0 0x%08h, %0d bytes",
               tag(),
               n_done,
               desc_idx[n_done],
               stat0,
               word_at(
                 env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_BYTES_OFS)
               )
               ));
      n_done++;
    end
    tail = new_tail;
    if (moved > 0) begin
      env.rd_ok(ca("CH_REF_BYTES"), v);
      ref_reg.push_back(64'(v));
    end
    next_submit();
  endtask

  // One interrupt service of the channel's enabled causes (doc/registers.rst, interrupts).
  task automatic service();
    bit [31:0] st;
    bit [31:0] en;
    bit [31:0] act;
    bit [31:0] ends;
    env.rd_ok(ca("CH_INT_STATUS"), st);
    env.rd_ok(ca("CH_INT_ENABLE"), en);
    act = st & en;
    if (act == 0) return;
    env.wr_ok(ca("CH_INT_STATUS"), act, "clear the causes read");
    if ((act & env.rm.bit_of("CH_INT_STATUS.ABORT_DONE")) != 0) begin
      if (!abort_wait) env.fail({tag(), ": ABORT_DONE without an abort"});
      n_abort_done++;
    end
    if ((act & env.rm.bit_of("CH_INT_STATUS.RING_STALL")) != 0) n_stall++;
    ends = env.rm.bit_of("CH_INT_STATUS.FRAME_DONE") | env.rm.bit_of("CH_INT_STATUS.FRAME_ERR") |
      env.rm.bit_of("CH_INT_STATUS.DESC_EMPTY") | env.rm.bit_of("CH_INT_STATUS.ABORT_DONE");
    // Bytes first: a frame's last slice is published before the frame completes
    if ((act & (ends | env.rm.bit_of("CH_INT_STATUS.SLICE_DONE"))) != 0) consume();
    if ((act & ends) != 0) complete();
    if ((act & env.rm.bit_of("CH_INT_STATUS.FRAME_ERR")) != 0) begin
      bit [31:0] s;
      n_frame_err++;
      if (n_frame_err > n_err_done) begin
        env.rd_ok(ca("CH_STATUS"), s);
        env.fail($sformatf(
                 "%s: FRAME_ERR %0d with %0d frames completed with an expected error, %s 0x%08h",
                 tag(),
                 n_frame_err,
                 n_err_done,
                 "CH_STATUS",
                 s
                 ));
      end
    end
    if ((act & env.rm.bit_of("CH_INT_STATUS.ABORT_DONE")) != 0 && abort_wait) begin
      abort_done();
      abort_wait = 1'b0;
      next_submit();
    end
  endtask

  // ABORT_DONE of a CH_ABORT written by the test (hook).
  virtual task automatic abort_done();
  endtask

  // After the last frame: the channel idle with every byte consumed and the last frame OK.
  task automatic final_regs();
    bit [31:0] s;
    bit [31:0] w;
    env.rd_ok(ca("CH_STATUS"), s);
    if (s[env.rm.lsb(
        "CH_STATUS.BUSY"
      )] || s[env.rm.lsb(
        "CH_STATUS.NEED_IDR"
      )] || !s[env.rm.lsb(
        "CH_STATUS.DESC_EMPTY"
      )] || s[15:8] != 0 || (descs.size() > 0 && int'(s[31:16]) != desc_idx[$]))
      env.fail($sformatf(
               "%s: CH_STATUS 0x%08h after the last frame (expected idle, no IDR needed, %s %0d)",
               tag(),
               s,
               "descriptor ring empty, last status OK for descriptor",
               desc_idx.size() > 0 ? desc_idx[$] : -1
               ));
    env.rd_ok(ca("CH_BS_WR_PTR"), w);
    if (w[31:28] != 0 || int'(w[27:0]) != rd_ptr)
      env.fail(
        $sformatf(
        "%s: CH_BS_WR_PTR %0d after the last frame, consumed up to %0d", tag(), w[27:0], rd_ptr));
  endtask

endclass
