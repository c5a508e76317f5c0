// fv_sch_ut_chan: the testbench's view of one channel: its register settings (as the register
// file holds them), its descriptor ring, HEAD and the expected TAIL, and the reference state
// that decides each descriptor's outcome in ring order (NEED_IDR, the last IDR frame's size,
// frame_num, the staging slot counter, the bitstream write pointer, the error capture and the
// interrupt causes raised and not yet reported).
class fv_sch_ut_chan;
  int ch;
  // Registers
  bit en;
  int cls;
  bit late_skip;
  int quantum;
  longint desc_base;
  int nring;
  int head;
  longint stg_base;
  int stg_size;
  int stg_cnt;
  longint save_base;
  int level;
  int cqpo;
  int slice_h;
  int rcm;
  int bs_size;
  // Ring and reference state
  fv_sch_ut_desc ring[];
  int tail;
  bit fetched;  // the descriptor at TAIL has been read since it became TAIL
  longint fetch_cycle;
  int fetch_tick;
  int dl_miss;  // CH_DL_MISS expected
  bit need_idr;
  bit has_seq;
  int seq_w;
  int seq_h;
  int fnum_next;
  int stg_ctr;
  int wptr;  // CH_BS_WR_PTR as the nal model published it
  fv_sch_ut_frame cur;  // started frame at TAIL (or null)
  int completed;
  int last_desc;
  int ref_bytes;  // CH_REF_BYTES of the last frame that ran and ended OK
  bit ref_known;  // CH_STATUS.LAST_DESC
  int codes[$];  // completion codes in ring order
  int done_seq[$];  // submission numbers in completion order
  // Error capture model
  bit err_vld;
  longint err_addr;
  int err_cli;
  int err_resp;
  int err_wr;
  // Interrupt causes raised and not yet seen in a record
  int cause_exp;
  int cause_seen;
  longint cause_t[6][$];  // raises not yet carried by a record, per cause bit
  bit cause_m[6][$];  // 1: a record may already have carried the raise

  function new(int ch);
    this.ch  = ch;
    need_idr = 1'b1;  // CH_STATUS.NEED_IDR resets to 1
  endfunction

  // A raised cause that no record can have carried yet
  function bit cause_open();
    for (int b = 0; b < 6; b++) foreach (cause_m[b][i]) if (!cause_m[b][i]) return 1'b1;
    return 1'b0;
  endfunction

  function bit ring_empty();
    return tail == head;
  endfunction

  // CH_CTRL.EN rising: the context reset of doc/sched.rst
  function void enable_rise();
    need_idr  = 1'b1;
    has_seq   = 1'b0;
    fnum_next = 0;
    stg_ctr   = 0;
    fetched   = 1'b0;
    dl_miss   = 0;
  endfunction
endclass
