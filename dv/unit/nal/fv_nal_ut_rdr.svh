// fv_nal_ut_rdr: the software reader of one channel's bitstream ring (doc/registers.rst,
// bitstream ring consumption): after a random pause (short or long) it reads the bytes from
// CH_BS_RD_PTR up to the published CH_BS_WR_PTR, cyclically across the ring end, checks each
// against the expected stream of the published slices in order, then moves CH_BS_RD_PTR.
// While held it reads nothing, so the packer finds the ring full. Counts ring wraps, the
// emulation-prevention sequences 00 00 03 that straddle the ring end and, per position, where
// the ring end fell inside a start code 00 00 00 01 (after its first, second or third byte) or
// an emulation-prevention sequence 00 00 03 xx (after its first, second or third byte). With
// fast set (throughput runs) it reads at every edge without pauses.
class fv_nal_ut_rdr;
  int               ch;
  virtual fv_nal_if vif;
  fv_nal_ut_mem     mem;
  longint unsigned  base;
  int               size;
  int               rd;
  int               wr;
  bit               hold;
  longint unsigned  t_next;
  byte unsigned     exp         [$];
  longint unsigned  checked;
  int               wraps;
  int               ep_straddle;
  byte unsigned     b1;
  byte unsigned     b2;
  byte unsigned     b3;
  int               sc_wrap     [3];  // start code split after byte 1, 2, 3
  int               ep_wrap     [3];  // emulation-prevention sequence split after byte 1, 2, 3
  bit               fast;

  function new(int ch, virtual fv_nal_if vif, fv_nal_ut_mem mem, longint unsigned base, int size);
    this.ch     = ch;
    this.vif    = vif;
    this.mem    = mem;
    this.base   = base;
    this.size   = size;
    rd          = 0;
    wr          = 0;
    hold        = 1'b0;
    t_next      = 0;
    checked     = 0;
    wraps       = 0;
    ep_straddle = 0;
    b1          = 8'hff;
    b2          = 8'hff;
    b3          = 8'hff;
    sc_wrap     = '{0, 0, 0};
    ep_wrap     = '{0, 0, 0};
    fast        = 1'b0;
  endfunction

  // A CH_BS_SIZE write with the ring drained: both pointers return to 0.
  function void ring_reset();
    if (!drained()) fv_ut_report::error($sformatf("ring %0d reset before it was drained", ch));
    rd                                             = 0;
    wr                                             = 0;
    vif.sch_reg_bs_rd_ptr[ch*FV_RING_W+:FV_RING_W] = '0;
  endfunction

  // Mask of the positions reached (bits 0..2 start code, 3..5 emulation prevention).
  function int wrap_mask();
    int m;
    m = 0;
    for (int k = 0; k < 3; k++) begin
      if (sc_wrap[k] > 0) m |= 1 << k;
      if (ep_wrap[k] > 0) m |= 1 << (3 + k);
    end
    return m;
  endfunction

  // A published slice: its bytes and the new CH_BS_WR_PTR.
  function void publish(const ref byte unsigned bytes[$], int wptr);
    foreach (bytes[i]) exp.push_back(bytes[i]);
    wr = wptr;
  endfunction

  function bit drained();
    return rd == wr && exp.size() == 0;
  endfunction

  function void step(longint unsigned now);
    byte unsigned b;
    int           d;
    if (hold || rd == wr || now < t_next) return;
    while (rd != wr) begin
      b = mem.rd8(base + longint'(rd));
      if (exp.size() == 0) begin
        fv_ut_report::error(
          $sformatf("ring %0d: byte %h at offset %0d beyond the published slices", ch, b, rd));
      end else begin
        if (b != exp[0])
          fv_ut_report::error(
            $sformatf(
            "ring %0d: offset %0d byte %h, expected %h (byte %0d)", ch, rd, b, exp[0], checked));
        void'(exp.pop_front());
      end
      if (b == 8'h03 && b1 == 8'h00 && b2 == 8'h00 && rd <= 1) ep_straddle++;
      if (b == 8'h01 && b1 == 8'h00 && b2 == 8'h00 && b3 == 8'h00 && rd <= 2) sc_wrap[2-rd]++;
      if (b == 8'h03 && b1 == 8'h00 && b2 == 8'h00 && rd <= 1) ep_wrap[1-rd]++;
      if (b == 8'h03 && b1 == 8'h00 && b2 == 8'h00 && rd == size - 1) ep_wrap[2]++;
      b3 = b2;
      b2 = b1;
      b1 = b;
      checked++;
      rd++;
      if (rd == size) begin
        rd = 0;
        wraps++;
      end
    end
    vif.sch_reg_bs_rd_ptr[ch*FV_RING_W+:FV_RING_W] = FV_RING_W'(rd);
    d = ($urandom_range(0, 1) == 1) ? $urandom_range(0, 60) : $urandom_range(200, 3000);
    if (fast) d = 0;
    t_next = now + longint'(d);
  endfunction
endclass
