// fv_tq_blk4_sb: scoreboard of the block pipeline. Blocks leave in input order; levels and
// reconstruction are compared with the model's, and each output's distance in cycles from
// its input is compared with the documented latency. A reset drops the blocks in flight.
// +tq_corrupt_lvl=<seq> / +tq_corrupt_rec=<seq> corrupt one expected value on purpose (the
// test must then fail), which shows that the comparison can fail.
class fv_tq_blk4_sb;
  fv_tq_blk4_txn lvl_q         [$];
  fv_tq_blk4_txn rec_q         [$];
  longint        in_cycle[int];
  int            lvl_lat;
  int            rec_lat;
  int            corrupt_lvl        = -1;
  int            corrupt_rec        = -1;
  int            checked_lvl;
  int            checked_rec;
  int            flushed;

  function new(int lvl_lat, int rec_lat);
    this.lvl_lat = lvl_lat;
    this.rec_lat = rec_lat;
    void'($value$plusargs("tq_corrupt_lvl=%d", corrupt_lvl));
    void'($value$plusargs("tq_corrupt_rec=%d", corrupt_rec));
  endfunction

  function void expect_blk(fv_tq_blk4_txn t);
    int pos = $urandom_range(0, 15);
    if (t.seq == corrupt_lvl) t.exp_lvl[pos] ^= 1;
    if (t.seq == corrupt_rec) t.exp_rec[pos] ^= 1;
    lvl_q.push_back(t);
    rec_q.push_back(t);
  endfunction

  // The monitor saw the block at the pipeline input in cycle cyc
  function void input_seen(int sb, longint cyc);
    in_cycle[sb] = cyc;
  endfunction

  function void check_lvl(int sb, logic [255:0] data, longint cyc);
    fv_tq_blk4_txn t;
    if (lvl_q.size() == 0) begin
      fv_ut_report::error($sformatf("blk4: levels with sideband %0d, no block in flight", sb));
      return;
    end
    t = lvl_q.pop_front();
    checked_lvl++;
    if (sb != (t.seq & 32'hffff)) begin
      fv_ut_report::error($sformatf("blk4: levels of block %0d, block %0d expected", sb, t.seq));
      return;
    end
    if (cyc - in_cycle[sb] != longint'(lvl_lat)) begin
      fv_ut_report::error($sformatf(
                          "blk4: levels of block %0d %0d cycles after the input, %0d expected",
                          t.seq,
                          cyc - in_cycle[sb],
                          lvl_lat
                          ));
    end
    for (int i = 0; i < 16; i++) begin
      if ($isunknown(data[16*i+:16]) || int'($signed(data[16*i+:16])) != t.exp_lvl[i]) begin
        fv_ut_report::error($sformatf(
                            "blk4: block %0d QP %0d intra %0d level %0d = %0d, model %0d",
                            t.seq,
                            t.qp,
                            t.intra,
                            i,
                            int'($signed(
                              data[16*i+:16]
                            )),
                            t.exp_lvl[i]
                            ));
      end
    end
  endfunction

  function void check_rec(int sb, logic [127:0] data, longint cyc);
    fv_tq_blk4_txn t;
    if (rec_q.size() == 0) begin
      fv_ut_report::error($sformatf("blk4: samples with sideband %0d, no block in flight", sb));
      return;
    end
    t = rec_q.pop_front();
    checked_rec++;
    if (sb != (t.seq & 32'hffff)) begin
      fv_ut_report::error($sformatf("blk4: samples of block %0d, block %0d expected", sb, t.seq));
      return;
    end
    if (cyc - in_cycle[sb] != longint'(rec_lat)) begin
      fv_ut_report::error($sformatf(
                          "blk4: samples of block %0d %0d cycles after the input, %0d expected",
                          t.seq,
                          cyc - in_cycle[sb],
                          rec_lat
                          ));
    end
    in_cycle.delete(sb);
    for (int i = 0; i < 16; i++) begin
      if ($isunknown(data[8*i+:8]) || int'(data[8*i+:8]) != t.exp_rec[i]) begin
        fv_ut_report::error($sformatf(
                            "blk4: block %0d QP %0d intra %0d sample %0d = %0d, model %0d",
                            t.seq,
                            t.qp,
                            t.intra,
                            i,
                            data[8*i+:8],
                            t.exp_rec[i]
                            ));
      end
    end
  endfunction

  function void flush();
    flushed += rec_q.size();
    lvl_q.delete();
    rec_q.delete();
    in_cycle.delete();
  endfunction

  function bit empty();
    return lvl_q.size() == 0 && rec_q.size() == 0;
  endfunction
endclass
