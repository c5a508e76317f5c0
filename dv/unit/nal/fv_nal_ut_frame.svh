// fv_nal_ut_frame: one frame of a channel: the frame-parameter table entry (doc/interfaces.rst,
// frame-parameter table lookup; fields the packer reads), its MB rows with random bodies, its
// slices (one row, one group of four rows or the whole frame) and the packer's reports owed
// for them. With an abort plan, the frame is aborted while slice abort_slice is open: after
// the release of that slice's first row and before the record of its second row is sent.
// With an error plan, the first staging read of row err_row returns SLVERR and the frame is
// aborted at that response (as sch does on the memory port's error report): the row's slice
// is dropped. With a ring-write error plan, the first ring burst of slice werr_slice returns
// SLVERR and the frame is aborted at that response. With an overflow plan, row ovf_row
// overflowed its slot (RWF_OVF; the first row of its slice with ovf_first, else a later one) and
// sch aborts the frame when the packer releases that row's slot (after the packer has seen the
// flag, so the flag alone drops the row's slice): the slice is dropped and one direct run-end
// report stands for the rest. With a record-abort plan, the frame is aborted at the request of
// slice rabt_slice's slice-table record write (after the ring writer's report): that write
// completes with FV_MRSP_DROP and the slice is reported dropped. With a ring-wait plan, slice 0
// is larger than the ring and the frame is aborted while that slice waits for ring space.
class fv_nal_ut_frame;
  int ch;
  int tag;
  int ft;
  bit idr;
  bit hdr;
  bit cls;
  int wmb;
  int hmb;
  int cropw;
  int croph;
  int cqpo;
  int fnum;
  int poc;
  int idrid;
  int level;
  longint unsigned stgb;
  int stgsz;
  int slh;
  int didc;
  int alpha;
  int beta;
  longint unsigned stab;
  int stabn;
  int didx;
  int abort_slice;  // -1: not aborted
  int abort_row;  // row whose record waits for the abort
  bit with_err;  // plan: a staging read of row err_row returns SLVERR
  int err_row;  // that row (-1: none); its frame is then aborted
  bit err_done;  // the error has been returned
  bit with_werr;  // plan: the first ring burst of slice werr_slice returns SLVERR
  int werr_slice;
  bit werr_done;
  bit with_ovf;  // plan: row ovf_row overflowed its staging slot
  bit ovf_first;  // that row starts its slice (else a later row of a multi-row slice)
  int ovf_row;
  bit with_rabt;  // plan: aborted at the record write of slice rabt_slice
  int rabt_slice;
  bit rabt_done;
  bit with_rwait;  // plan: slice 0 exceeds the ring and is aborted while it waits
  bit aborted;  // sch_abort of the tag has been set
  int nsl;  // slices of the frame
  fv_nal_ut_row rows[$];
  fv_nal_ut_slice slices[$];  // in stream order, the reports owed for the frame

  function bit [FV_FTB_W-1:0] entry();
    bit [FV_FTB_W-1:0] e;
    e                                     = '0;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]         = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]         = FV_FTB_FT_W'(ft);
    e[FV_FTB_IDR_LSB+:FV_FTB_IDR_W]       = idr;
    e[FV_FTB_HDR_LSB+:FV_FTB_HDR_W]       = hdr;
    e[FV_FTB_CLS_LSB+:FV_FTB_CLS_W]       = cls;
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W]   = FV_FTB_MBWM1_W'(wmb - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W]   = FV_FTB_MBHM1_W'(hmb - 1);
    e[FV_FTB_CROPW_LSB+:FV_FTB_CROPW_W]   = FV_FTB_CROPW_W'(cropw);
    e[FV_FTB_CROPH_LSB+:FV_FTB_CROPH_W]   = FV_FTB_CROPH_W'(croph);
    e[FV_FTB_QP_LSB+:FV_FTB_QP_W]         = FV_FTB_QP_W'(26);
    e[FV_FTB_SLH_LSB+:FV_FTB_SLH_W]       = FV_FTB_SLH_W'(slh);
    e[FV_FTB_DIDC_LSB+:FV_FTB_DIDC_W]     = FV_FTB_DIDC_W'(didc);
    e[FV_FTB_DALPHA_LSB+:FV_FTB_DALPHA_W] = FV_FTB_DALPHA_W'(alpha);
    e[FV_FTB_DBETA_LSB+:FV_FTB_DBETA_W]   = FV_FTB_DBETA_W'(beta);
    e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W]     = FV_FTB_CQPO_W'(cqpo);
    e[FV_FTB_FNUM_LSB+:FV_FTB_FNUM_W]     = FV_FTB_FNUM_W'(fnum);
    e[FV_FTB_POC_LSB+:FV_FTB_POC_W]       = FV_FTB_POC_W'(poc);
    e[FV_FTB_IDRID_LSB+:FV_FTB_IDRID_W]   = FV_FTB_IDRID_W'(idrid);
    e[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W]   = FV_FTB_LEVEL_W'(level);
    e[FV_FTB_STGB_LSB+:FV_FTB_STGB_W]     = FV_FTB_STGB_W'(stgb);
    e[FV_FTB_STGSZ_LSB+:FV_FTB_STGSZ_W]   = FV_FTB_STGSZ_W'(stgsz);
    e[FV_FTB_STAB_LSB+:FV_FTB_STAB_W]     = FV_FTB_STAB_W'(stab);
    e[FV_FTB_STABN_LSB+:FV_FTB_STABN_W]   = FV_FTB_STABN_W'(stabn);
    e[FV_FTB_DIDX_LSB+:FV_FTB_DIDX_W]     = FV_FTB_DIDX_W'(didx);
    return e;
  endfunction

  // Rows of height hmb in slices of slh; every slice's bytes below ring_max (a slice must fit
  // in the ring, doc/formats.rst, bitstream ring): the body sizes halve until they do.
  function void gen(int max_bits, int ring_max, bit with_abort);
    int mb;
    int tries;
    bit fits;
    mb    = max_bits;
    tries = 0;
    do begin
      gen_rows(mb);
      make_slices(with_abort);
      fits = 1'b1;
      foreach (slices[i]) if (slices[i].bytes.size() > ring_max) fits = 1'b0;
      mb = (mb > 64) ? mb / 2 : mb;
      tries++;
    end while (!fits && tries < 8);
    if (!fits) $fatal(1, "fv_nal_ut_frame: no frame fits the ring of %0d bytes", ring_max);
  endfunction

  // Ring offset after the frame's published slices from offset pos in a ring of size bytes;
  // counts the emulation-prevention sequences 00 00 03 whose 0x03 falls at ring offset 0 or 1
  // (the sequence straddles the ring end) and the slices that wrap.
  function int place(int pos, int size, ref int straddles, ref int wraps);
    int o;
    foreach (slices[j]) begin
      if (slices[j].dropped) continue;
      if (pos + slices[j].bytes.size() > size) wraps++;
      foreach (slices[j].bytes[i]) begin
        o = (pos + i) % size;
        if (i >= 2 && o <= 1 && slices[j].bytes[i] == 8'h03 && slices[j].bytes[i-1] == 8'h00 &&
            slices[j].bytes[i-2] == 8'h00)
          straddles++;
      end
      pos = (pos + slices[j].bytes.size()) % size;
    end
    return pos;
  endfunction

  // Ring-end positions that the frame's published slices reach from offset pos in a ring of
  // size bytes, as a mask: bit k - 1 (k = 1, 2, 3) when the ring end falls after the k-th byte
  // of a start code 00 00 00 01, bit 3 + k - 1 when it falls after the k-th byte of an
  // emulation-prevention sequence 00 00 03 xx.
  function int wrap_bins(int pos, int size);
    int m;
    int o;
    m = 0;
    foreach (slices[j]) begin
      if (slices[j].dropped) continue;
      foreach (slices[j].bytes[i]) begin
        o = (pos + i) % size;
        if (i >= 3 && o <= 2 && slices[j].bytes[i] == 8'h01 && slices[j].bytes[i-1] == 8'h00 &&
            slices[j].bytes[i-2] == 8'h00 && slices[j].bytes[i-3] == 8'h00)
          m |= 1 << (2 - o);
        if (i >= 2 && (o <= 1 || o == size - 1) && slices[j].bytes[i] == 8'h03 &&
            slices[j].bytes[i-1] == 8'h00 && slices[j].bytes[i-2] == 8'h00)
          m |= 1 << ((o == size - 1) ? 5 : 4 - o);
      end
      pos = (pos + slices[j].bytes.size()) % size;
    end
    return m;
  endfunction

  // A ring write of slice j failed and the frame is aborted: slice j is reported dropped and,
  // when it is not the last, one direct run-end report stands for the rest.
  function void drop_from(int j);
    fv_nal_ut_slice s;
    slices[j].dropped = 1'b1;
    while (slices.size() > j + 1) void'(slices.pop_back());
    if (!slices[j].last) begin
      s         = new();
      s.k       = j + 1;
      s.run_end = 1'b1;
      s.dropped = 1'b1;
      s.rlast   = 1'b1;
      slices.push_back(s);
    end
  endfunction

  function int slice_rows();
    return (slh == UT_SLH_ROW) ? 1 : ((slh == UT_SLH_GROUP) ? 4 : hmb);
  endfunction

  function void gen_rows(int max_bits);
    fv_nal_ut_row r;
    int           sr;
    int           sqp;
    rows.delete();
    sr  = slice_rows();
    sqp = 26;
    for (int y = 0; y < hmb; y++) begin
      r     = new();
      r.ch  = ch;
      r.tag = tag;
      r.mby = y;
      r.wmb = wmb;
      r.frm = this;
      if (y % sr == 0) begin
        sqp = $urandom_range(12, 39);
        r.gen_first(ft, max_bits, sqp);
      end else begin
        r.gen_next(ft, max_bits, sqp);
      end
      r.flg                  = '0;
      r.flg[FV_RWF_SLC_ROW0] = (y % sr == 0);
      r.flg[FV_RWF_SLC_LAST] = (y % sr == sr - 1) || (y == hmb - 1);
      r.flg[FV_RWF_FRM_LAST] = (y == hmb - 1);
      r.flg[FV_RWF_RUN_LAST] = (y == hmb - 1);
      rows.push_back(r);
    end
  endfunction

  // Expected reports: published slices with their bytes; with an abort plan, the open slice
  // dropped and (when it is not the last) one direct run-end report for the rest.
  function void make_slices(bit with_abort);
    fv_nal_ut_slice s;
    int             sr;
    int             ns;
    int             cand[$];
    slices.delete();
    sr          = slice_rows();
    ns          = (hmb + sr - 1) / sr;
    nsl         = ns;
    abort_slice = -1;
    abort_row   = -1;
    err_row     = -1;
    ovf_row     = -1;
    if (with_ovf) begin
      // A first row is taken from a slice that is not the frame's last, so that the dropped
      // slice's report and the run-end report differ.
      for (int y = 0; y < hmb; y++)
      if ((y % sr == 0) == ovf_first && !(ovf_first && y + sr >= hmb)) cand.push_back(y);
      if (cand.size() == 0) $fatal(1, "fv_nal_ut_frame: no row for the overflow plan");
      ovf_row = cand[$urandom_range(0, cand.size() - 1)];
      cand.delete();
      abort_slice = ovf_row / sr;
      rows[ovf_row].make_ovf(stgsz);
    end else if (with_err) begin
      for (int y = 0; y < hmb; y++) if (rows[y].nbits > 0) cand.push_back(y);
      if (cand.size() > 0) begin
        err_row     = cand[$urandom_range(0, cand.size() - 1)];
        abort_slice = err_row / sr;
      end
      cand.delete();
    end else if (with_abort) begin
      for (int j = 0; j < ns; j++) if (hmb - j * sr >= 2 && sr >= 2) cand.push_back(j);
      if (cand.size() > 0) begin
        abort_slice = cand[$urandom_range(0, cand.size() - 1)];
        abort_row   = abort_slice * sr + 1;
      end
    end
    for (int j = 0; j < ns; j++) begin
      s         = new();
      s.y0      = j * sr;
      s.rows    = (hmb - s.y0 < sr) ? hmb - s.y0 : sr;
      s.k       = j;
      s.sps_pps = hdr && (j == 0);
      s.last    = (j == ns - 1);
      s.rlast   = s.last;
      s.qp      = rows[s.y0].qp;
      if (abort_slice >= 0 && j > abort_slice) begin
        s.run_end = 1'b1;
        s.dropped = 1'b1;
        s.rlast   = 1'b1;
        slices.push_back(s);
        break;
      end
      s.dropped = (j == abort_slice);
      // The overflowed row has no complete body: its dropped slice has no expected bytes.
      if (!(with_ovf && s.dropped)) expect_bytes(s);
      slices.push_back(s);
    end
  endfunction

  function void expect_bytes(fv_nal_ut_slice s);
    fv_nal_ut_row r;
    int           n;
    nalut_slice_begin(s.y0 * wmb, ft, int'(idr), fnum, idrid, poc, s.qp, didc, alpha, beta,
                      int'(s.sps_pps), level, cropw, croph, cqpo);
    for (int y = s.y0; y < s.y0 + s.rows; y++) begin
      r = rows[y];
      nalut_row_begin(r.lead, r.trail, int'(r.lead >= wmb), r.qp, int'(r.carr), r.qpdp, r.nbits);
      foreach (r.pcm[i]) nalut_row_pcm(r.pcm[i]);
      foreach (r.body[i]) nalut_row_byte(int'(r.body[i]));
      if (nalut_row_end() != 0) $fatal(1, "fv_nal_ut_frame: row %0d body short", y);
    end
    n = nalut_slice_end();
    s.bytes.delete();
    for (int i = 0; i < n; i++) s.bytes.push_back(byte'(nalut_byte(i)));
  endfunction
endclass
