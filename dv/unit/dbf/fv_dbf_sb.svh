// fv_dbf_sb: scoreboard of the deblocking filter. Runs are registered when their tag's entry
// is written; every write (RECW, DBSV) and restore read must carry the tag of a run in flight
// and fall into that frame's tiles or save area; a run-done event must come after every MB of
// the run was handed over and after the responses of all the run's writes. At the done event
// of a frame's last run, every byte of the frame's luma and CbCr tiles equals the model's
// deblocked frame and was written exactly once (doc/dbf.rst, transactions of one MB: the
// bottom rows of a preempted run's last MB row are written only by the resumed run); at the
// done event of a run that saves (DIDC 0, not the frame's last run), each column's save
// record was written once, bytes 0..111 equal the model's frame cut after that row (pixels
// and the deblocking data word of doc/formats.rst, deblocking save area) and the reserved
// word is zero; a resumed run of a DIDC 0 frame reads each column's record exactly once
// (W reads of 128 bytes) before its done event, other runs read nothing.
// +dbf_corrupt_frame=<id> flips one expected luma byte of that frame on purpose (the test
// must then fail), which shows that the comparison can fail; +dbf_corrupt_restore inverts the
// data of every restore read (the test must then fail: the restored state is used).
class fv_dbf_sb;
  fv_dbf_run run_of_tag[4];
  int pend_wr[4];
  int rd_col[4][int];  // restore reads per save-area column, by tag
  int sv_col[4][int];  // save write bursts per column, by tag
  bit [7:0] mem[longint];
  int wcnt[longint];
  int corrupt_frame = -1;
  bit corrupt_restore;
  int n_frames;
  int n_started;  // runs registered
  int n_runs;  // run-done events taken
  int n_saves;
  int n_restores;
  int n_mbs;
  longint n_bytes;
  longint n_changed;  // bytes the model's filter changed
  int n_didc[3];
  int n_kind[8];
  int flushed;

  function new();
    void'($value$plusargs("dbf_corrupt_frame=%d", corrupt_frame));
    corrupt_restore = $test$plusargs("dbf_corrupt_restore");
  endfunction

  local function void bump(ref int cnt[int], input int i);
    if (cnt.exists(i)) cnt[i]++;
    else cnt[i] = 1;
  endfunction

  function int free_tag();
    for (int t = 0; t < 4; t++) if (run_of_tag[t] == null) return t;
    return -1;
  endfunction

  function bit idle();
    foreach (run_of_tag[t]) if (run_of_tag[t] != null) return 0;
    return 1;
  endfunction

  function void run_start(fv_dbf_run r, int tag);
    n_started++;
    r.tag           = tag;
    run_of_tag[tag] = r;
    pend_wr[tag]    = 0;
    rd_col[tag].delete();
    sv_col[tag].delete();
    if (r.k == 0) begin
      // A new frame: its tile and save areas start empty
      for (longint a = r.frm.recy; a < r.frm.recy + 256 * longint'(r.frm.w * r.frm.h); a++) begin
        mem.delete(a);
        wcnt.delete(a);
      end
      for (longint a = r.frm.recc; a < r.frm.recc + 128 * longint'(r.frm.w * r.frm.h); a++) begin
        mem.delete(a);
        wcnt.delete(a);
      end
      for (longint a = r.frm.dbsv; a < r.frm.dbsv + 128 * longint'(r.frm.w); a++) mem.delete(a);
    end
  endfunction

  local function fv_dbf_run run_of(int tag, string what);
    if (tag < 0 || tag > 3 || run_of_tag[tag] == null) begin
      fv_ut_report::error($sformatf("dbf: %s with tag %0d of no run in flight", what, tag));
      return null;
    end
    return run_of_tag[tag];
  endfunction

  // A write request of client RECW (save 0) or DBSV (save 1) at a of len + 1 beats
  function void write_req(bit save, longint a, int len, int tag, int ch);
    fv_dbf_run r = run_of(tag, save ? "save write" : "tile write");
    longint    n = longint'(FV_MEM_BEAT_B) * (longint'(len) + 1);
    if (r == null) return;
    pend_wr[tag]++;
    if (save) begin
      if ((a - r.frm.dbsv) % 128 != 0 || n != 128) begin
        fv_ut_report::error($sformatf("dbf: save write %h + %0d is not one column record", a, n));
      end
      bump(sv_col[tag], int'((a - r.frm.dbsv) / 128));
      if (a < r.frm.dbsv || a + n > r.frm.dbsv + 128 * longint'(r.frm.w)) begin
        fv_ut_report::error($sformatf("dbf: save write %h + %0d outside the save area", a, n));
      end else if (r.frm.didc != 0 || r.last()) begin
        fv_ut_report::error($sformatf(
                            "dbf: save write in a run that does not save (idc %0d)", r.frm.didc));
      end
    end else if (r.frm.exp_rec(a) < 0 || r.frm.exp_rec(a + n - 1) < 0) begin
      fv_ut_report::error($sformatf("dbf: tile write %h + %0d outside the frame's tiles", a, n));
    end else if (r.frm.tile_of(a) != r.frm.tile_of(a + n - 1)) begin
      fv_ut_report::error($sformatf("dbf: tile write %h + %0d crosses a tile", a, n));
    end
    if (ch != r.frm.ch) begin
      fv_ut_report::error($sformatf("dbf: write with channel %0d, frame's %0d", ch, r.frm.ch));
    end
  endfunction

  function void write_byte(longint a, bit [7:0] d);
    mem[a] = d;
    if (wcnt.exists(a)) wcnt[a]++;
    else wcnt[a] = 1;
  endfunction

  function void write_rsp(int tag);
    if (tag >= 0 && tag < 4 && pend_wr[tag] > 0) pend_wr[tag]--;
  endfunction

  // A restore read at a of len + 1 beats: only a resumed run of a DIDC 0 frame reads, and
  // only what the run before it saved
  function void read_req(longint a, int len, int tag, int ch);
    fv_dbf_run r = run_of(tag, "restore read");
    longint    n = longint'(FV_MEM_BEAT_B) * (longint'(len) + 1);
    if (r == null) return;
    n_restores++;
    if (ch != r.frm.ch) begin
      fv_ut_report::error($sformatf("dbf: restore read with channel %0d, frame's %0d", ch, r.frm.ch
                          ));
    end
    if ((a - r.frm.dbsv) % 128 != 0 || n != 128) begin
      fv_ut_report::error($sformatf("dbf: restore read %h + %0d is not one column record", a, n));
    end
    bump(rd_col[tag], int'((a - r.frm.dbsv) / 128));
    if (r.k == 0 || r.frm.didc != 0) begin
      fv_ut_report::error($sformatf(
                          "dbf: restore read in run %0d of a frame with idc %0d", r.k, r.frm.didc));
    end
    if (a < r.frm.dbsv || a + n > r.frm.dbsv + 128 * longint'(r.frm.w)) begin
      fv_ut_report::error($sformatf("dbf: restore read %h + %0d outside the save area", a, n));
    end
    for (longint i = a; i < a + n; i++) begin
      if ((i - r.frm.dbsv) % 128 < 112 && !mem.exists(i)) begin
        fv_ut_report::error($sformatf("dbf: restore read of byte %h that was never saved", i));
        break;
      end
    end
  endfunction

  function bit [7:0] read_byte(longint a);
    bit [7:0] d = mem.exists(a) ? mem[a] : 8'h00;
    return corrupt_restore ? ~d : d;
  endfunction

  local function void check_save(fv_dbf_run r);
    fv_dbf_frm f = r.frm;
    int        e;
    n_saves++;
    for (int x = 0; x < f.w; x++) begin
      if (!sv_col[r.tag].exists(x) || sv_col[r.tag][x] != 1) begin
        fv_ut_report::error($sformatf(
                            "dbf: frame %0d save record %0d written %0d times",
                            f.id,
                            x,
                            sv_col[r.tag].exists(
                              x
                            ) ? sv_col[r.tag][x] : 0
                            ));
      end
      for (int o = 0; o < 128; o++) begin
        longint a = f.dbsv + 128 * longint'(x) + longint'(o);
        e = o < 112 ? f.exp_save(r.k + 1, x, o) : 0;
        if (!mem.exists(a)) begin
          fv_ut_report::error($sformatf(
                              "dbf: frame %0d save record %0d byte %0d not written", f.id, x, o));
          return;
        end
        if (int'(mem[a]) != e) begin
          fv_ut_report::error(
            $sformatf(
            "dbf: frame %0d save record %0d byte %0d = %h, model %02h", f.id, x, o, mem[a], e));
          return;
        end
      end
    end
  endfunction

  local function void check_frame(fv_dbf_frm f);
    int e;
    int errs = 0;
    n_frames++;
    n_didc[f.didc]++;
    for (int pl = 0; pl < 2; pl++) begin
      longint base = pl == 0 ? f.recy : f.recc;
      longint n = (pl == 0 ? 256 : 128) * longint'(f.w * f.h);
      for (longint a = base; a < base + n && errs < 4; a++) begin
        e = f.exp_rec(a);
        if (f.id == corrupt_frame && a == base + n / 2) e = e ^ 1;
        n_bytes++;
        if (e != f.unf_rec(a)) n_changed++;
        if (!mem.exists(a)) begin
          fv_ut_report::error($sformatf(
                              "dbf: frame %0d %s byte %0d (MB row %0d) not written",
                              f.id,
                              pl == 0 ? "luma" : "CbCr",
                              a - base,
                              f.rec_row(
                                a
                              )
                              ));
          errs++;
        end else if (int'(mem[a]) != e) begin
          fv_ut_report::error($sformatf(
                              {
                                "dbf: frame %0d (idc %0d slh %0d %0dx%0d) %s tile byte %0d ",
                                "(MB %0d) = %h, model %02h"
                              },
                              f.id,
                              f.didc,
                              f.slh,
                              f.w,
                              f.h,
                              pl == 0 ? "luma" : "CbCr",
                              a - base,
                              int'((a - base) / (pl == 0 ? 256 : 128)),
                              mem[a],
                              e
                              ));
          errs++;
        end else if (wcnt[a] != 1) begin
          fv_ut_report::error($sformatf(
                              "dbf: frame %0d %s byte %0d written %0d times",
                              f.id,
                              pl == 0 ? "luma" : "CbCr",
                              a - base,
                              wcnt[a]
                              ));
          errs++;
        end
      end
    end
    for (int y = 0; y < f.h; y++) for (int x = 0; x < f.w; x++) n_kind[f.grid[x][y].mbk]++;
    f.free_model();
  endfunction

  // Run-done event (sampled before the write responses of the same edge)
  function void run_done(int tag);
    fv_dbf_run r = run_of(tag, "run done");
    if (r == null) return;
    n_runs++;
    if (r.sent != r.mbs.size()) begin
      fv_ut_report::error($sformatf("dbf: run done after %0d of %0d MBs", r.sent, r.mbs.size()));
    end
    if (pend_wr[tag] != 0) begin
      fv_ut_report::error($sformatf("dbf: run done with %0d writes without response", pend_wr[tag]
                          ));
    end
    if (r.k > 0 && r.frm.didc == 0) begin
      for (int x = 0; x < r.frm.w; x++) begin
        if (!rd_col[tag].exists(x) || rd_col[tag][x] != 1) begin
          fv_ut_report::error($sformatf(
                              "dbf: frame %0d run %0d read save record %0d %0d times",
                              r.frm.id,
                              r.k,
                              x,
                              rd_col[tag].exists(
                                x
                              ) ? rd_col[tag][x] : 0
                              ));
        end
      end
    end
    n_mbs += r.mbs.size();
    r.done = 1;
    r.frm.runs_done++;
    run_of_tag[tag] = null;
    if (r.last()) check_frame(r.frm);
    else if (r.frm.didc == 0) check_save(r);
  endfunction

  function void flush();
    foreach (run_of_tag[t]) begin
      if (run_of_tag[t] != null) begin
        flushed++;
        run_of_tag[t].frm.free_model();
      end
      run_of_tag[t] = null;
      pend_wr[t]    = 0;
    end
  endfunction
endclass
