// fv_nal_ut_row: one MB row as the CAVLC coder leaves it in its staging slot (doc/formats.rst,
// row staging slots; doc/algorithms-coding.rst, row staging and joining): the row-done record's
// fields, the I_PCM alignment points and the body bytes (rich in 0x00 and 0x01..0x03, so that
// emulation prevention has work). Makes the record (FV_ROWR) and the slot image.
typedef class fv_nal_ut_frame;

class fv_nal_ut_row;
  fv_nal_ut_frame                frm;  // the row's frame
  int                            ch;
  int                            tag;
  int                            mby;
  int                            slot;
  int                            wmb;
  int                            nbits;
  int                            lead;
  int                            trail;
  bit                            carr;
  int                            qpdp;
  int                            pcm                                                       [ $];
  int                            qp;
  bit             [FV_RWF_N-1:0] flg;
  byte unsigned                  body                                                      [];
  bit                            sent;  // the record has been taken by the packer
  bit                            hold;  // the record waits for the frame's abort
  bit                            ovf;  // the row overflowed its slot (record flag RWF_OVF)

  // Body bytes for nbits bits; the bits after the last one are zero (doc/formats.rst, body).
  function void make_body();
    int nb;
    int k;
    nb   = (nbits + 7) / 8;
    body = new[nb];
    for (int i = 0; i < nb; i++) begin
      k = $urandom_range(0, 99);
      if (k < 40) body[i] = 8'h00;
      else if (k < 55) body[i] = byte'($urandom_range(1, 3));
      else body[i] = byte'($urandom_range(0, 255));
    end
    if (nb > 0 && (nbits % 8) != 0) body[nb-1] &= byte'(8'hff << (8 - nbits % 8));
  endfunction

  // n distinct increasing positions in [1, nbits - 1], none equal to avoid (-1: none).
  function void make_points(int n, int avoid);
    int p;
    int tries;
    pcm.delete();
    tries = 0;
    while (pcm.size() < n && tries < 10000) begin
      p = $urandom_range(1, nbits - 1);
      tries++;
      if (p == avoid) continue;
      if (p inside {pcm}) continue;
      pcm.push_back(p);
    end
    pcm.sort();
  endfunction

  // A slice's first row: no carrier; in P and B slices skip runs at both ends, sometimes all
  // skipped (LEAD = W, TRAIL = 0, NBITS = 0).
  function void gen_first(int ft, int max_bits, int slice_qp);
    int coded;
    carr = 1'b0;
    qpdp = 0;
    qp   = slice_qp;
    pcm.delete();
    if (ft != UT_FT_I && $urandom_range(0, 99) < 15) begin
      lead  = wmb;
      trail = 0;
      nbits = 0;
      body  = new[0];
      return;
    end
    coded = (ft == UT_FT_I) ? wmb : $urandom_range(1, wmb);
    lead  = $urandom_range(0, wmb - coded);
    trail = wmb - coded - lead;
    nbits = $urandom_range(8, max_bits);
    if ($urandom_range(0, 99) < 25 && nbits > 8)
      make_points($urandom_range(1, (coded < 3) ? coded : 3), -1);
    make_body();
  endfunction

  // A further row of a multi-row slice: LEAD = 0 and a carrier at QPDP, or (sometimes) all
  // MBs I_PCM without a carrier.
  function void gen_next(int ft, int max_bits, int slice_qp);
    int coded;
    int lo;
    int hi;
    lead = 0;
    lo   = (slice_qp - 12 < 0) ? 0 : slice_qp - 12;
    hi   = (slice_qp + 12 > 51) ? 51 : slice_qp + 12;
    qp   = $urandom_range(lo, hi);
    if ($urandom_range(0, 99) < 8 && max_bits > 16 * wmb) begin
      carr  = 1'b0;
      qpdp  = 0;
      trail = 0;
      nbits = $urandom_range(8 * wmb, max_bits);
      make_points(wmb, -1);
      make_body();
      return;
    end
    carr  = 1'b1;
    coded = $urandom_range(1, wmb);
    trail = (ft == UT_FT_I) ? 0 : wmb - coded;
    if (ft == UT_FT_I) coded = wmb;
    nbits = $urandom_range(8, max_bits);
    qpdp  = $urandom_range(1, nbits - 1);
    pcm.delete();
    if ($urandom_range(0, 99) < 25 && coded > 1 && nbits > 8)
      make_points($urandom_range(1, (coded - 1 < 2) ? coded - 1 : 2), qpdp);
    make_body();
  endfunction

  // The row overflowed its slot of stgsz bytes: the coder wrote the body up to the slot end
  // only, NBITS counts more bits than the slot holds, and the record carries RWF_OVF
  // (doc/interfaces.rst, CAVLC, row staging and the NAL packer).
  function void make_ovf(int stgsz);
    int cap;
    cap = stgsz - body_ofs();
    pcm.delete();
    carr  = 1'b0;
    qpdp  = 0;
    nbits = 8 * cap + $urandom_range(1, 400);
    body  = new[cap];
    foreach (body[i]) body[i] = byte'($urandom_range(0, 255));
    ovf             = 1'b1;
    flg[FV_RWF_OVF] = 1'b1;
  endfunction

  function bit [FV_ROWR_W-1:0] record();
    bit [FV_ROWR_W-1:0] r;
    r                                     = '0;
    r[FV_ROWR_TAG_LSB+:FV_ROWR_TAG_W]     = FV_ROWR_TAG_W'(tag);
    r[FV_ROWR_CH_LSB+:FV_ROWR_CH_W]       = FV_ROWR_CH_W'(ch);
    r[FV_ROWR_MBY_LSB+:FV_ROWR_MBY_W]     = FV_ROWR_MBY_W'(mby);
    r[FV_ROWR_STG_LSB+:FV_ROWR_STG_W]     = FV_ROWR_STG_W'(slot);
    r[FV_ROWR_NBITS_LSB+:FV_ROWR_NBITS_W] = FV_ROWR_NBITS_W'(nbits);
    r[FV_ROWR_LEAD_LSB+:FV_ROWR_LEAD_W]   = FV_ROWR_LEAD_W'(lead);
    r[FV_ROWR_TRAIL_LSB+:FV_ROWR_TRAIL_W] = FV_ROWR_TRAIL_W'(trail);
    r[FV_ROWR_CARR_LSB+:FV_ROWR_CARR_W]   = carr;
    r[FV_ROWR_QPDP_LSB+:FV_ROWR_QPDP_W]   = FV_ROWR_QPDP_W'(qpdp);
    r[FV_ROWR_PCMN_LSB+:FV_ROWR_PCMN_W]   = FV_ROWR_PCMN_W'(pcm.size());
    r[FV_ROWR_QP_LSB+:FV_ROWR_QP_W]       = FV_ROWR_QP_W'(qp);
    r[FV_ROWR_ENDQP_LSB+:FV_ROWR_ENDQP_W] = FV_ROWR_ENDQP_W'(qp);
    r[FV_ROWR_FLG_LSB+:FV_ROWR_FLG_W]     = flg;
    return r;
  endfunction

  // Body offset in the slot: 32 + 4 PCMCAP, PCMCAP = 4 ceil(W_mb / 4).
  function int body_ofs();
    return 32 + 16 * ((wmb + 3) / 4);
  endfunction
endclass
