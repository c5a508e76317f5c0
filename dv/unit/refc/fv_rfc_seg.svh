// fv_rfc_seg: one belt segment (a group at multi-camera, an MB row in rows-in-turn order): its
// group-start event, its belt tops and, for P and B frames, the fill reads doc/belt.rst (Fill
// order and look-ahead) expects: columns 0 .. W_mb - 1 in order, per column the in-frame tile
// rows of L0 in increasing order, then those of L1, one 256-byte tile each. The memory model
// records per column the reads whose last beat the unit took and the cycle of its first beat.
class fv_rfc_seg;
  fv_rfc_pic pic;
  int idx;  // segment number in the test
  int gy0;  // first MB row of the group
  int rows;  // MB rows of the group
  int rrow;  // row started (rows in turn), else 0
  int btop[2];  // belt top / 16 per list
  int kb;  // geometry index: 0 P, 1 B
  int nl;  // belts: 1 (P) or 2 (B)
  int first_mb;  // index in the picture's coding order of its first MB
  int n_mb;  // MBs of the segment
  longint base;  // ring position of tile column -K
  int xb;  // bottom-row MBs released
  // Expected fill reads and their progress
  longint exp_addr[$];
  int exp_col[$];
  int exp_ptr;  // next expected read
  int col_reads[];  // expected reads per column
  int col_done[];  // reads of the column whose last beat was taken
  longint col_beat0[];  // cycle of the column's first beat taken (-1: none)
  int col_taken[];  // fill reads of the column taken by the memory model

  function new(fv_rfc_pic pic, int idx, int gy0, int rows, int rrow, int btop0, int btop1);
    this.pic  = pic;
    this.idx  = idx;
    this.gy0  = gy0;
    this.rows = rows;
    this.rrow = rrow;
    btop[0]   = btop0;
    btop[1]   = btop1;
    kb        = (pic.ft == FT_B) ? 1 : 0;
    nl        = (pic.ft == FT_B) ? 2 : 1;
    if (pic.ft != FT_I) plan_reads();
  endfunction

  // In-frame belt tile rows of list l: tr_lo = max(0, -BTOP) .. tr_hi = min(TR - 1,
  // H_mb - 1 - BTOP)
  function int tr_lo(int l);
    return (btop[l] < 0) ? -btop[l] : 0;
  endfunction

  function int tr_hi(int l);
    int hi = pic.h_mb - 1 - btop[l];
    return (hi > GEO_TR[kb] - 1) ? GEO_TR[kb] - 1 : hi;
  endfunction

  function void plan_reads();
    col_reads = new[pic.w_mb];
    col_done  = new[pic.w_mb];
    col_beat0 = new[pic.w_mb];
    col_taken = new[pic.w_mb];
    for (int c = 0; c < pic.w_mb; c++) begin
      col_taken[c] = 0;
      col_reads[c] = 0;
      col_done[c]  = 0;
      col_beat0[c] = -1;
      for (int l = 0; l < nl; l++) begin
        for (int tr = tr_lo(l); tr <= tr_hi(l); tr++) begin
          int tile = (btop[l] + tr) * pic.w_mb + c;
          exp_addr.push_back(pic.refs[l].base + 256 * longint'(tile));
          exp_col.push_back(c);
          col_reads[c]++;
        end
      end
    end
  endfunction

  function logic [FV_GRP_W-1:0] grp();
    logic [FV_GRP_W-1:0] d = '0;
    d[FV_GRP_TAG_LSB+:FV_GRP_TAG_W]   = FV_GRP_TAG_W'(pic.tag);
    d[FV_GRP_CH_LSB+:FV_GRP_CH_W]     = FV_GRP_CH_W'(pic.ch);
    d[FV_GRP_FT_LSB+:FV_GRP_FT_W]     = FV_GRP_FT_W'(pic.ft);
    d[FV_GRP_GY0_LSB+:FV_GRP_GY0_W]   = FV_GRP_GY0_W'(gy0);
    d[FV_GRP_ROWS_LSB+:FV_GRP_ROWS_W] = FV_GRP_ROWS_W'(rows);
    for (int l = 0; l < FV_NLIST; l++) begin
      d[FV_GRP_BTOP_LSB+l*FV_GRP_BTOP_W+:FV_GRP_BTOP_W] = FV_GRP_BTOP_W'(btop[l]);
    end
    d[FV_GRP_RIT_LSB]                 = RIT;
    d[FV_GRP_RROW_LSB+:FV_GRP_RROW_W] = FV_GRP_RROW_W'(rrow);
    d[FV_GRP_RUNF_LSB]                = (gy0 == 0 && rrow == 0);
    d[FV_GRP_FRMF_LSB]                = (gy0 == 0 && rrow == 0);
    return d;
  endfunction

  // Every in-frame tile of columns lo .. hi has returned all its beats
  function bit cols_filled(int lo, int hi);
    for (int c = (lo < 0 ? 0 : lo); c <= hi && c < pic.w_mb; c++) begin
      if (col_done[c] != col_reads[c]) return 0;
    end
    return 1;
  endfunction

  // What tile column c (of a granted lease) holds, doc/refc.rst, Abort: EXP_REF the padded
  // reference; in an aborted frame a column that issued no read was admitted with the abort
  // bit set and holds zero tiles (EXP_ZERO), its left padding follows column 0 and a right
  // padding column replicates column W_mb - 1 or is zero; any other tile may hold either
  // (EXP_EITHER: a read completed locally returns zero data)
  function int expect_col(int c);
    int cc = (c < 0) ? 0 : (c >= pic.w_mb) ? pic.w_mb - 1 : c;
    if (!pic.aborted) return EXP_REF;
    if (col_taken[cc] == 0) return EXP_ZERO;
    return EXP_EITHER;
  endfunction

  function bit reads_complete();
    return exp_ptr == exp_addr.size();
  endfunction
endclass
