// fv_tq_blk4_txn: one 4x4 block of the block pipeline with its expected levels and samples.
// The residual is source minus prediction (the only residuals the pipeline receives), so
// its range is -255..255.
class fv_tq_blk4_txn;
  bit     [5:0] qp;
  bit           intra;
  int           shape;  // 0 uniform, 1 small residual, 2 extreme, 3 zero, 4 flat
  int           src                                                              [16];
  int           pred                                                             [16];
  int           res                                                              [16];
  int           exp_lvl                                                          [16];
  int           exp_rec                                                          [16];
  int           seq;
  longint       in_cycle;  // cycle in which the block was presented

  // Scalars with $urandom (randomize() is slow in this simulator), samples by shape, then the
  // expected values from the reference model
  function void fill(int qp_sel, int intra_sel);
    int base = $urandom_range(0, 255);
    int hi = $urandom_range(0, 1);
    int r = $urandom_range(0, 99);
    qp    = 6'(qp_sel);
    intra = intra_sel[0];
    shape = r < 40 ? 0 : r < 70 ? 1 : r < 85 ? 2 : r < 90 ? 3 : 4;
    for (int i = 0; i < 16; i++) begin
      case (shape)
        0: begin
          src[i]  = $urandom_range(0, 255);
          pred[i] = $urandom_range(0, 255);
        end
        1: begin
          pred[i] = $urandom_range(0, 255);
          src[i]  = pred[i] + $urandom_range(0, 16) - 8;
          if (src[i] < 0) src[i] = 0;
          if (src[i] > 255) src[i] = 255;
        end
        2: begin
          // Largest magnitudes, with a random sign pattern per position or per block
          src[i]  = (hi != 0) ^ ((i % 3) == 0) ? 255 : 0;
          pred[i] = 255 - src[i];
          if ($urandom_range(0, 3) == 0) begin
            src[i]  = hi != 0 ? 255 : 0;
            pred[i] = 255 - src[i];
          end
        end
        3: begin
          src[i]  = base;
          pred[i] = base;
        end
        default: begin
          src[i]  = base;
          pred[i] = $urandom_range(0, 255);
        end
      endcase
      res[i] = src[i] - pred[i];
    end
    for (int i = 0; i < 16; i++) tqut_blk4_set(i, res[i], pred[i]);
    tqut_blk4_run(int'(qp), int'(intra));
    for (int i = 0; i < 16; i++) begin
      exp_lvl[i] = tqut_blk4_lvl(i);
      exp_rec[i] = tqut_blk4_rec(i);
    end
  endfunction
endclass
