// fv_vlc_res_gen: stimulus of the residual coder. First a directed sweep: every coeff_token
// entry (TotalCoeff, TrailingOnes) of the four nC columns and of chroma DC, every total_zeros
// entry of the 4x4 table (16- and 15-coefficient blocks) and of the chroma DC table, and every
// run_before entry (zerosLeft 1..14, each run); then every block kind with every level pattern
// (all-zero, sparse, trailing ones, dense, escapes, all at the clamp, single, more than ten
// coefficients), then random blocks. Every block is followed by a tagged raw pair, so the
// output's tagged pairs delimit the blocks; further raw pairs at random.
class fv_vlc_res_gen;
  int            seq;
  int            sweep_left       = 4 * 8 * 4;
  bit            after_block;
  fv_vlc_res_txn directed_q  [$];

  function new();
    fv_vlc_res_txn t;
    int            pos[$];
    // coeff_token: four nC columns with 16-coefficient blocks, then chroma DC
    for (int cls = 0; cls < 5; cls++) begin
      for (int tc = 0; tc <= (cls == 4 ? 4 : 16); tc++) begin
        for (int t1 = 0; t1 <= (tc < 3 ? tc : 3); t1++) begin
          t = new();
          if (cls == 4) t.make_tc(fv_vlc_res_txn::K_CDC, -1, tc, t1, -1);
          else t.make_tc(fv_vlc_res_txn::K_LUMA, fv_vlc_res_txn::nc_of_class(cls), tc, t1, -1);
          directed_q.push_back(t);
        end
      end
    end
    // total_zeros: 16- and 15-coefficient blocks, chroma DC
    for (int k = 0; k < 3; k++) begin
      int n = k == 0 ? 16 : k == 1 ? 15 : 4;
      for (int tc = 1; tc < n; tc++) begin
        for (int tz = 0; tz <= n - tc; tz++) begin
          int kind = k == 0 ? fv_vlc_res_txn::K_LUMA : k == 1 ? fv_vlc_res_txn::K_AC :
              fv_vlc_res_txn::K_CDC;
          t = new();
          t.make_tc(kind, fv_vlc_res_txn::nc_of_class($urandom_range(0, 3)), tc, $urandom_range(
                    0, tc < 3 ? tc : 3), tz);
          directed_q.push_back(t);
        end
      end
    end
    // run_before: two coefficients, the higher at zerosLeft + 1, the lower run below it
    for (int zl = 1; zl <= 14; zl++) begin
      for (int run = 0; run <= zl; run++) begin
        t = new();
        pos.delete();
        pos.push_back(zl + 1);
        pos.push_back(zl - run);
        t.make_at(fv_vlc_res_txn::K_LUMA, fv_vlc_res_txn::nc_of_class($urandom_range(0, 3)), pos,
                  $urandom_range(0, 2));
        directed_q.push_back(t);
      end
    end
  endfunction

  function fv_vlc_res_txn next();
    fv_vlc_res_txn t;
    if (after_block || $urandom_range(0, 99) < 10) begin
      t = new();
      t.make_raw($urandom_range(1, 15));
      after_block = 0;
    end else if (directed_q.size() > 0) begin
      t           = directed_q.pop_front();
      after_block = 1;
    end else if (sweep_left > 0) begin
      t = new();
      sweep_left--;
      t.make_block((sweep_left / 8) % 4, sweep_left % 8);
      after_block = 1;
    end else begin
      t = new();
      t.make_block($urandom_range(0, 3), $urandom_range(0, 7));
      after_block = 1;
    end
    t.seq = seq++;
    return t;
  endfunction
endclass
