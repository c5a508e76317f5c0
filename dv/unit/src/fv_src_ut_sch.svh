// fv_src_ut_sch: the MB sequencer side of the source fetch testbench. Allocates a random free
// frame tag for each new frame, writes its frame-parameter entry while the valid bit is low,
// raises the valid bit, then offers the frame's MB commands in coding order with random gaps;
// the next frame starts as soon as the last command is taken, so frames overlap in src. A tag
// is freed (valid bit low) when rfn has released the frame's last MB. Every accepted command
// is recorded with its expected slot and its expected read requests for the other classes,
// and a command accepted while all slots are in use is an error. A reset discards the frames
// in flight.
class fv_src_ut_sch;
  virtual fv_src_if vif;
  int gap_pct;
  int max_wmb;
  int max_hmb;
  int frames_left;
  int frames_started;
  int mbs_accepted;
  int flushed;  // accepted MBs whose record a reset discarded
  int in_use;  // accepted minus releases driven by rfn
  bit nv12_seen[2];
  fv_src_ut_frame tag_frame[FV_TAG_N];
  fv_src_ut_mb exp_q[$];  // accepted MBs, in order (for rfn)
  fv_src_ut_req req_q[$];  // expected read requests, in order (for mem)
  local fv_src_ut_frame cur;
  local int k;
  local int slot_next;
  local int vld_wait;

  function new(virtual fv_src_if vif);
    this.vif = vif;
  endfunction

  // Queues n frames of at most wmb x hmb MBs
  function void add_frames(int n, int wmb, int hmb);
    frames_left += n;
    max_wmb = wmb;
    max_hmb = hmb;
  endfunction

  function bit idle();
    if (cur != null || frames_left != 0) return 1'b0;
    foreach (tag_frame[t]) if (tag_frame[t] != null) return 1'b0;
    return 1'b1;
  endfunction

  local function void free_tags();
    foreach (tag_frame[t]) begin
      if (tag_frame[t] != null && tag_frame[t] != cur &&
          tag_frame[t].released == tag_frame[t].mbs()) begin
        vif.ftab_vld[t] <= 1'b0;
        tag_frame[t] = null;
      end
    end
  endfunction

  local function void start_frame();
    int free[$];
    int t;
    foreach (tag_frame[i]) if (tag_frame[i] == null && vif.ftab_vld[i] === 1'b0) free.push_back(i);
    if (free.size() == 0) return;
    free.shuffle();
    t   = free[0];
    cur = new(frames_started, t, max_wmb, max_hmb);
    frames_started++;
    frames_left--;
    nv12_seen[cur.nv12] = 1'b1;
    tag_frame[t]        = cur;
    k                   = 0;
    vif.ftab[t*FV_FTB_W+:FV_FTB_W] <= cur.entry;
    vld_wait = 2;
  endfunction

  // A reset discards every frame in flight: its records, requests and tags
  local function void flush();
    flushed += exp_q.size();
    exp_q.delete();
    req_q.delete();
    foreach (tag_frame[t]) tag_frame[t] = null;
    vif.ftab_vld <= '0;
    cur       = null;
    k         = 0;
    in_use    = 0;
    slot_next = 0;
    vld_wait  = 0;
  endfunction

  task run();
    bit offered;
    vif.mbc_valid <= 1'b0;
    vif.ftab_vld  <= '0;
    offered = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.mbc_valid <= 1'b0;
        offered = 1'b0;
        flush();
        continue;
      end
      if (offered && vif.mbc_ready) begin
        fv_src_ut_mb mb;
        if (in_use >= FV_SRC_SLOTS) begin
          fv_ut_report::error("src accepted an MB command with every slot in use");
        end
        mb = new(cur, k, vif.mbc_data, slot_next, $time);
        exp_q.push_back(mb);
        cur.reqs(k, req_q);
        slot_next = (slot_next + 1) % FV_SRC_SLOTS;
        in_use++;
        mbs_accepted++;
        k++;
        vif.mbc_valid <= 1'b0;
        offered = 1'b0;
        if (k == cur.mbs()) begin
          cur = null;
        end
      end
      free_tags();
      if (offered) continue;
      if (cur == null) begin
        if (frames_left > 0) start_frame();
        continue;
      end
      // the entry is written one cycle before its valid bit rises, the valid bit one cycle
      // before the first command
      if (vld_wait == 2) begin
        vif.ftab_vld[cur.tag] <= 1'b1;
        vld_wait = 1;
        continue;
      end
      if (vld_wait == 1) begin
        vld_wait = 0;
        continue;
      end
      if ($urandom_range(0, 99) < gap_pct) continue;
      vif.mbc_valid <= 1'b1;
      vif.mbc_data  <= cur.mbh(k);
      offered = 1'b1;
    end
  endtask
endclass
