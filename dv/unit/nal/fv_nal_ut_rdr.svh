// fv_nal_ut_rdr: the software reader of one channel's bitstream ring (doc/registers.rst,
// bitstream ring consumption): after a random pause (short or long) it reads the bytes from
// CH_BS_RD_PTR up to the published CH_BS_WR_PTR, cyclically across the ring end, checks each
// against the expected stream of the published slices in order, then moves CH_BS_RD_PTR.
// While held it reads nothing, so the packer finds the ring full. Counts ring wraps and the
// emulation-prevention sequences 00 00 03 that straddle the ring end.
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
    t_next = now + longint'(d);
  endfunction
endclass
