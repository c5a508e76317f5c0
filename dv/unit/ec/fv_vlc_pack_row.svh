// fv_vlc_pack_row: one staging row for the bit packer: its slot (base, size, body offset),
// row-end fields, and its MBs as command lists (data pairs, uncounted data pairs, the
// carrier's insertion point, I_PCM alignment points, MB end); the expected body bits come
// from the reference model's bit writer, the insertion points and MB sizes from the pairs.
// Half the rows are sparse (codes mostly zero, the rest small values), so that the NAL units
// made of them have the zero-byte runs that emulation prevention acts on.
class fv_vlc_pack_row;
  // Pair commands (fv_vlc_pack's command encoding of its pair tag)
  localparam int PK_DATA = 0;
  localparam int PK_MBSEL = 1;
  localparam int PK_ROWBEG = 2;
  localparam int PK_QPD = 3;
  localparam int PK_ALIGN = 4;
  localparam int PK_ROWEND = 5;
  localparam int PK_DATA_NC = 6;
  localparam int PK_MBEND = 7;

  typedef struct {
    int        cmd;
    bit [31:0] code;
    int        len;
  } pair_t;

  int           seq;
  int           ctx;
  longint       base;
  longint       size;
  longint       bofs;
  int           ch;
  int           ftag;
  longint       mby;
  int           slot;
  longint       lead;
  longint       trail;
  longint       mbcnt;
  longint       qp;
  bit           carrier;
  bit     [4:0] flg;
  int           rseq;
  pair_t        mbs     [$] [$];
  // Expected results
  bit           body    [$];
  longint       qpd_pos;
  longint       pcm_pos [$];
  int           mb_bits [$];
  int           mb_arg  [$];
  bit           ovf;
  bit           sparse;

  local function pair_t mk(int cmd, bit [31:0] code, int len);
    pair_t p;
    p.cmd  = cmd;
    p.code = code;
    p.len  = len;
    return p;
  endfunction

  local function pair_t data(int cmd);
    int n = $urandom_range(0, 9) == 0 ? 32 : $urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 24);
    bit [31:0] c = n == 0 ? 32'd0 : n == 32 ? 32'($urandom) : 32'($urandom) & ((32'd1 << n) - 1);
    if (sparse && n > 0) c = $urandom_range(0, 99) < 80 ? 32'd0 : 32'($urandom_range(1, 3));
    return mk(cmd, c, n);
  endfunction

  // A row of nmb MBs; long rows (or a small slot) overflow
  function void make(int seq_i, int ctx_i, int nmb, bit small_slot);
    int     bits = 0;
    longint pos = 0;
    seq     = seq_i;
    ctx     = ctx_i;
    slot    = $urandom_range(0, 15);
    base    = 64'h10_0000_0000 + 64'(seq % 64) * 64'h1_0000;
    size    = small_slot ? 256 : longint'(256 * $urandom_range(4, 16));
    ch      = $urandom_range(0, 7);
    ftag    = $urandom_range(0, 3);
    mby     = longint'($urandom_range(0, 255));
    lead    = longint'($urandom_range(0, 3));
    trail   = longint'($urandom_range(0, 3));
    mbcnt   = longint'(nmb) + lead + trail;
    // Body offset of doc/formats.rst (row staging slots): 32 + 4 PCMCAP, PCMCAP = 4 ceil(W / 4)
    bofs    = 32 + 16 * ((mbcnt + 3) / 4);
    qp      = longint'($urandom_range(0, 51));
    carrier = $urandom_range(0, 1) != 0;
    flg     = 5'($urandom_range(0, 15));
    rseq    = $urandom_range(0, 65535);
    sparse  = $urandom_range(0, 1) != 0;
    qpd_pos = 0;
    ecut_str_clear();
    mbs.delete();
    for (int m = 0; m < nmb; m++) begin
      pair_t l                                                       [$];
      int    np = $urandom_range(1, 30);
      int    counted = 0;
      bit    pcm_mb = 0;  // one I_PCM alignment point per MB at most
      for (int i = 0; i < np; i++) begin
        pair_t p;
        int    r = $urandom_range(0, 99);
        if (r < 8) p = data(PK_DATA_NC);
        else if (r < 11 && !(carrier && m == 0) && !pcm_mb) p = mk(PK_ALIGN, 0, 0);
        else p = data(PK_DATA);
        if (carrier && m == 0 && i == np / 2) begin
          l.push_back(mk(PK_QPD, 0, 0));
          qpd_pos = pos;
          if (p.len == 0) p = mk(p.cmd, 32'd1, 1);
        end
        if (p.cmd == PK_ALIGN) pcm_pos.push_back(pos);
        if (p.cmd == PK_ALIGN) pcm_mb = 1;
        if (p.cmd == PK_ALIGN) begin
          // Samples follow an alignment point, so no two points share an offset
          l.push_back(p);
          p = mk(PK_DATA, 32'($urandom), 32);
        end
        l.push_back(p);
        begin
          ecut_str_put(p.len, int'(p.code));
          pos += longint'(p.len);
          if (p.cmd == PK_DATA) counted += p.len;
        end
      end
      mb_arg.push_back(int'($urandom));
      mb_bits.push_back(counted);
      l.push_back(mk(PK_MBEND, 32'(mb_arg[m]), 0));
      mbs.push_back(l);
    end
    bits = ecut_str_bits();
    body.delete();
    for (int i = 0; i < bits; i++) body.push_back(ecut_str_bit(i) != 0);
    begin
      int nb = (bits + 7) / 8;
      ovf = longint'(nb) > size - bofs;
    end
  endfunction
endclass
