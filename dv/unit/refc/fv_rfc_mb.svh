// fv_rfc_mb: one MB of a frame in coding order: its MB-command fields (doc/interfaces.rst, MB
// command), its belt segment and the state of its lease in the testbench (granted, reads
// outstanding, release time).
class fv_rfc_mb;
  fv_rfc_pic pic;
  fv_rfc_seg seg;  // null for I frames
  int mbx;
  int mby;
  int pos;
  int grow;
  bit [11:0] flg;
  int btop[2];  // belt top / 16 per list
  // Lease state
  bit granted;
  bit released;
  longint grant_cyc;
  longint rel_cyc;  // earliest release cycle
  int outstanding;  // reads issued to a port and not answered

  function new(fv_rfc_pic pic, int mbx, int mby, int pos, int grow);
    this.pic  = pic;
    this.mbx  = mbx;
    this.mby  = mby;
    this.pos  = pos;
    this.grow = grow;
  endfunction

  function logic [FV_MBH_W-1:0] mbh();
    logic [FV_MBH_W-1:0] d = '0;
    d[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(pic.tag);
    d[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(pic.ch);
    d[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(pic.ft);
    d[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(mbx);
    d[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(mby);
    d[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(pos);
    d[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(grow);
    d[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = flg;
    d[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(26);
    d[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(grow);
    for (int l = 0; l < FV_NLIST; l++) begin
      d[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] = FV_MBH_BTOP_W'(btop[l]);
    end
    return d;
  endfunction

  function logic [FV_LSQ_W-1:0] lsq();
    logic [FV_LSQ_W-1:0] d = '0;
    d[FV_LSQ_TAG_LSB+:FV_LSQ_TAG_W] = FV_LSQ_TAG_W'(pic.tag);
    d[FV_LSQ_POS_LSB+:FV_LSQ_POS_W] = FV_LSQ_POS_W'(pos);
    d[FV_LSQ_MBX_LSB+:FV_LSQ_MBX_W] = FV_LSQ_MBX_W'(mbx);
    d[FV_LSQ_MBY_LSB+:FV_LSQ_MBY_W] = FV_LSQ_MBY_W'(mby);
    return d;
  endfunction

  function logic [FV_LSR_W-1:0] lsr();
    logic [FV_LSR_W-1:0] d = '0;
    d[FV_LSR_TAG_LSB+:FV_LSR_TAG_W] = FV_LSR_TAG_W'(pic.tag);
    d[FV_LSR_POS_LSB+:FV_LSR_POS_W] = FV_LSR_POS_W'(pos);
    return d;
  endfunction

  function string name();
    return $sformatf("tag %0d pos %0d MB (%0d, %0d)", pic.tag, pos, mbx, mby);
  endfunction
endclass
