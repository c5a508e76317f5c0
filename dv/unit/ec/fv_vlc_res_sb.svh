// fv_vlc_res_sb: scoreboard of the residual coder. Expected elements in input order; the
// bits of untagged output pairs accumulate until a tagged pair (a raw element) arrives, and
// are then compared with the expected block's model bits; the raw pair is compared itself.
// +ec_corrupt_blk=<seq> flips one expected bit of that block on purpose (the test must then
// fail), which shows that the comparison can fail.
// Coverage of the checked blocks, derived from their levels by the syntax rules of clause
// 9.2 (independent of the coder): coeff_token entries per nC column and chroma DC,
// total_zeros entries of both tables, run_before entries (zerosLeft 1..6 and above 6), and
// the level_prefix escapes (prefix 14 and 15 at suffixLength 0, prefix 15 at 1..6).
class fv_vlc_res_sb;
  fv_vlc_res_txn exp_q[$];
  bit acc[$];
  int corrupt_blk = -1;
  int blocks;
  int raws;
  int bits;
  int flushed;
  int ct_cov[5][17][4];  // [nC column, 4: chroma DC][TotalCoeff][TrailingOnes]
  int tz_cov[2][16][17];  // [0: 4x4, 1: chroma DC][TotalCoeff][total_zeros]
  int rb_cov[8][15];  // [min(zerosLeft, 7)][run_before]
  int p14_sl0;  // level_prefix 14 at suffixLength 0
  int esc_cov[7];  // level_prefix 15 at suffixLength 0..6

  function new();
    void'($value$plusargs("ec_corrupt_blk=%d", corrupt_blk));
  endfunction

  function void push(fv_vlc_res_txn t);
    if (!t.raw && t.seq == corrupt_blk) begin
      int mid = t.exp_bits.size() / 2;
      if (t.exp_bits.size() > 0) t.exp_bits[mid] ^= 1;
      else t.exp_bits.push_back(1'b1);
    end
    exp_q.push_back(t);
  endfunction

  function void pair(bit [31:0] code, int len, int tag);
    fv_vlc_res_txn t;
    if (len > 32) begin
      fv_ut_report::error($sformatf("res: pair length %0d", len));
      return;
    end
    if (tag == 0) begin
      for (int i = len - 1; i >= 0; i--) acc.push_back(code[i]);
      return;
    end
    if (exp_q.size() > 0 && !exp_q[0].raw) begin
      t = exp_q.pop_front();
      check_block(t);
    end else if (acc.size() != 0) begin
      fv_ut_report::error($sformatf("res: %0d block bits where no block was expected", acc.size()));
    end
    acc.delete();
    if (exp_q.size() == 0 || !exp_q[0].raw) begin
      fv_ut_report::error($sformatf("res: raw pair tag %0d where none was expected", tag));
      return;
    end
    t = exp_q.pop_front();
    raws++;
    if (tag != t.tag || len != t.len || (len > 0 && (code << (32 - len)) != (t.code << (32 - len))))
    begin
      fv_ut_report::error($sformatf(
                          "res: raw element %0d out as (%h, %0d, tag %0d), in (%h, %0d, tag %0d)",
                          t.seq,
                          code,
                          len,
                          tag,
                          t.code,
                          t.len,
                          t.tag
                          ));
    end
  endfunction

  // Syntax elements of a block from its levels (clause 9.2), counted into the bins
  function void sample_cov(fv_vlc_res_txn t);
    int n = t.max_num();
    int tc = 0;
    int t1 = 0;
    int top = -1;
    int cls;
    int zl;
    int prev;
    int sl;
    int k = 0;
    int mag;
    int lc;
    bit first = 1;
    for (int i = n - 1; i >= 0; i--) begin
      if (t.lvl[i] == 0) continue;
      if (top < 0) top = i;
      tc++;
    end
    for (int i = n - 1; i >= 0 && t1 < 3; i--) begin
      if (t.lvl[i] == 0) continue;
      if (t.lvl[i] == 1 || t.lvl[i] == -1) t1++;
      else break;
    end
    cls = t.kind == fv_vlc_res_txn::K_CDC ? 4 : t.nc < 2 ? 0 : t.nc < 4 ? 1 : t.nc < 8 ? 2 : 3;
    ct_cov[cls][tc][t1]++;
    if (tc == 0) return;
    zl = top + 1 - tc;
    if (tc < n) tz_cov[cls == 4 ? 1 : 0][tc][zl]++;
    // run_before of each coefficient but the lowest, while zeros are left
    prev = top;
    for (int i = top - 1; i >= 0 && zl > 0; i--) begin
      if (t.lvl[i] == 0) continue;
      rb_cov[zl > 7 ? 7 : zl][prev - i - 1]++;
      zl -= prev - i - 1;
      prev = i;
    end
    // Levels after the trailing ones, highest first, with the suffixLength adaptation
    sl = (tc > 10 && t1 < 3) ? 1 : 0;
    for (int i = n - 1; i >= 0; i--) begin
      if (t.lvl[i] == 0) continue;
      k++;
      if (k <= t1) continue;
      mag = t.lvl[i] < 0 ? -t.lvl[i] : t.lvl[i];
      lc  = 2 * (mag - 1) + (t.lvl[i] < 0 ? 1 : 0);
      if (first && t1 < 3) lc -= 2;
      first = 0;
      if (sl == 0) begin
        if (lc >= 14 && lc < 30) p14_sl0++;
        if (lc >= 30) esc_cov[0]++;
      end else if (lc >= (15 << sl)) begin
        esc_cov[sl]++;
      end
      if (sl == 0) sl = 1;
      if (mag > (3 << (sl - 1)) && sl < 6) sl++;
    end
  endfunction

  // Bins not hit, as text (empty when all are hit)
  function string holes();
    string s = "";
    int    miss = 0;
    for (int c = 0; c < 5; c++) begin
      for (int tc = 0; tc <= (c == 4 ? 4 : 16); tc++) begin
        for (int t1 = 0; t1 <= (tc < 3 ? tc : 3); t1++) begin
          if (ct_cov[c][tc][t1] == 0) begin
            miss++;
            s = {s, $sformatf(" coeff_token(col %0d, %0d, %0d)", c, tc, t1)};
          end
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      for (int tc = 1; tc < (k == 0 ? 16 : 4); tc++) begin
        for (int tz = 0; tz <= (k == 0 ? 16 : 4) - tc; tz++) begin
          if (tz_cov[k][tc][tz] == 0) begin
            miss++;
            s = {s, $sformatf(" total_zeros(%0d, %0d, %0d)", k, tc, tz)};
          end
        end
      end
    end
    for (int zl = 1; zl <= 7; zl++) begin
      for (int r = 0; r <= (zl < 7 ? zl : 14); r++) begin
        if (rb_cov[zl][r] == 0) begin
          miss++;
          s = {s, $sformatf(" run_before(%0d, %0d)", zl, r)};
        end
      end
    end
    if (p14_sl0 == 0) s = {s, " level_prefix 14 at suffixLength 0"};
    for (int l = 0; l < 7; l++) begin
      if (esc_cov[l] == 0) s = {s, $sformatf(" level_prefix 15 at suffixLength %0d", l)};
    end
    return s;
  endfunction

  function void check_block(fv_vlc_res_txn t);
    string lv = "";
    blocks++;
    sample_cov(t);
    bits += acc.size();
    if (acc != t.exp_bits) begin
      for (int i = 0; i < t.max_num(); i++) lv = {lv, $sformatf(" %0d", t.lvl[i])};
      fv_ut_report::error($sformatf(
                          "res: block %0d kind %0d nC %0d: %0d bits, model %0d; levels%s",
                          t.seq,
                          t.kind,
                          t.nc,
                          acc.size(),
                          t.exp_bits.size(),
                          lv
                          ));
      for (int i = 0; i < acc.size() && i < t.exp_bits.size(); i++) begin
        if (acc[i] != t.exp_bits[i]) begin
          fv_ut_report::error($sformatf("res: block %0d first differs at bit %0d", t.seq, i));
          break;
        end
      end
    end
  endfunction

  function void flush();
    flushed += exp_q.size();
    exp_q.delete();
    acc.delete();
  endfunction
endclass
