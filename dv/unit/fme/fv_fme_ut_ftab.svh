// fv_fme_ut_ftab: the scheduler's frame-parameter table as fme sees it (doc/interfaces.rst,
// frame-parameter table lookup). Frames take the FV_TAG_N entries in turn (tag = frame id mod
// FV_TAG_N). An entry is given to a new frame only when every MB of the frame that held it
// has been handed to md; the valid bit falls first, the entry is written in the next cycle
// (random fields apart from channel, frame type and FME) and the valid bit rises in the cycle
// after, so that an entry never changes while its valid bit is high. Entries not yet used
// hold random fields with valid low.
class fv_fme_ut_ftab;
  virtual fv_fme_if vif;
  fv_fme_ut_trk trk;
  int rewrites;  // entries given to a new frame while another frame had used them
  local logic [FV_FTB_W-1:0] ent[FV_TAG_N];
  local bit vld[FV_TAG_N];
  local int owner[FV_TAG_N];  // frame id of the entry, -1 none
  local int step_of[FV_TAG_N];  // 0 idle, 1 valid low, 2 written
  local int want[FV_TAG_N];  // frame id waiting for the entry, -1 none

  function new(virtual fv_fme_if vif, fv_fme_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
  endfunction

  local function logic [FV_FTB_W-1:0] random_entry();
    logic [FV_FTB_W-1:0] e;
    for (int b = 0; b < FV_FTB_W; b += 32) e[b+:32] = $urandom;
    return e;
  endfunction

  // Table after a reset of the test: random entries, every valid bit low
  function void clear();
    for (int t = 0; t < FV_TAG_N; t++) begin
      ent[t]     = random_entry();
      vld[t]     = 1'b0;
      owner[t]   = -1;
      step_of[t] = 0;
      want[t]    = -1;
    end
  endfunction

  task init();
    clear();
    drive();
  endtask

  // Whether the entry of frame f's tag holds f and is valid; asks for it otherwise
  function bit ready(fv_fme_ut_frame f);
    int t;
    t = f.tag();
    if (owner[t] == f.id && vld[t] && step_of[t] == 0) return 1'b1;
    want[t] = f.id;
    return 1'b0;
  endfunction

  local function bit old_done(int t);
    if (owner[t] < 0) return 1'b1;
    return trk.md_xfer[trk.frames[owner[t]].last_idx] >= 0;
  endfunction

  local task drive();
    logic [FV_TAG_N*FV_FTB_W-1:0] tab;
    logic [         FV_TAG_N-1:0] v;
    for (int t = 0; t < FV_TAG_N; t++) begin
      tab[t*FV_FTB_W+:FV_FTB_W] = ent[t];
      v[t]                      = vld[t];
    end
    vif.ftab     <= tab;
    vif.ftab_vld <= v;
  endtask

  task step();
    for (int t = 0; t < FV_TAG_N; t++) begin
      case (step_of[t])
        0: begin
          if (want[t] >= 0 && want[t] != owner[t] && old_done(t)) begin
            vld[t]     = 1'b0;
            step_of[t] = 1;
          end
        end
        1: begin
          fv_fme_ut_frame f;
          f                                    = trk.frames[want[t]];
          ent[t]                               = random_entry();
          ent[t][FV_FTB_CH_LSB+:FV_FTB_CH_W]   = FV_FTB_CH_W'($urandom_range(0, CFG_NUM_CH - 1));
          ent[t][FV_FTB_FT_LSB+:FV_FTB_FT_W]   = FV_FTB_FT_W'(f.ft);
          ent[t][FV_FTB_FME_LSB+:FV_FTB_FME_W] = FV_FTB_FME_W'(f.fme);
          if (owner[t] >= 0) rewrites++;
          owner[t]   = f.id;
          step_of[t] = 2;
        end
        default: begin
          vld[t]     = 1'b1;
          step_of[t] = 0;
          want[t]    = -1;
        end
      endcase
    end
    drive();
  endtask
endclass
