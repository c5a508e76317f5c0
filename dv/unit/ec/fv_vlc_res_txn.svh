// fv_vlc_res_txn: one element of the residual coder's input: a raw pair (code, length, tag)
// or a residual block (levels of its coded coefficients, nC, block kind) with the model's bits.
class fv_vlc_res_txn;
  // Block kinds: coded coefficient count and nC column
  localparam int K_LUMA = 0;  // luma 4x4, 16 coefficients, nC 0..16
  localparam int K_I16DC = 1;  // Intra16x16 DC, 16 coefficients
  localparam int K_AC = 2;  // Intra16x16 AC or chroma AC, 15 coefficients
  localparam int K_CDC = 3;  // chroma DC, 4 coefficients, nC = -1
  localparam int LEVEL_MAX = 2063;

  bit        raw;
  bit [31:0] code;
  int        len;
  int        tag;
  int        kind;
  int        nc;
  int        pattern;
  int        lvl     [16];
  bit        exp_bits[ $];
  int        seq;

  function int max_num();
    return kind == K_CDC ? 4 : kind == K_AC ? 15 : 16;
  endfunction

  function void make_raw(int tag_sel);
    raw = 1;
    len = $urandom_range(0, 99) < 10 ? ($urandom_range(0, 1) != 0 ? 32 : 0) : $urandom_range(1, 32);
    code = len == 0 ? 32'd0 : len == 32 ? 32'($urandom) : 32'($urandom) & ((32'd1 << len) - 1);
    tag = tag_sel;
  endfunction

  local function int rand_mag(int sel);
    int r = $urandom_range(0, 99);
    case (sel)
      0: return $urandom_range(1, 3);
      1: return r < 50 ? $urandom_range(1, 3) : $urandom_range(4, 40);
      default: begin
        // Escape region: suffixLength thresholds, level_prefix 14 and 15, and the clamp
        if (r < 20) return LEVEL_MAX;
        if (r < 30) return LEVEL_MAX - $urandom_range(0, 16);
        if (r < 55) return $urandom_range(8, 30);
        if (r < 80) return $urandom_range(31, 300);
        return $urandom_range(300, LEVEL_MAX);
      end
    endcase
  endfunction

  local function int sgn(int m);
    return $urandom_range(0, 1) != 0 ? -m : m;
  endfunction

  // nC of a coeff_token column: 0 (0 <= nC < 2), 1 (2..3), 2 (4..7), 3 (8..16)
  static function int nc_of_class(int cls);
    case (cls)
      0:       return $urandom_range(0, 1);
      1:       return $urandom_range(2, 3);
      2:       return $urandom_range(4, 7);
      default: return $urandom_range(8, 16);
    endcase
  endfunction

  // A block with nonzero coefficients exactly at the given scan positions (coded order) and
  // exactly t1 trailing ones: the t1 highest are +-1, the next one (when t1 < 3) has a
  // magnitude of at least 2, the others are random.
  function void make_at(int kind_sel, int nc_sel, int pos[$], int t1);
    raw     = 0;
    kind    = kind_sel;
    pattern = 8;
    nc      = kind == K_CDC ? -1 : nc_sel;
    for (int i = 0; i < 16; i++) lvl[i] = 0;
    pos.rsort();
    foreach (pos[k]) begin
      if (k < t1) lvl[pos[k]] = sgn(1);
      else if (k == t1 && t1 < 3) lvl[pos[k]] = sgn($urandom_range(2, 3) == 2 ? 2 : rand_mag(2));
      else lvl[pos[k]] = sgn(rand_mag($urandom_range(0, 2)));
    end
    model_bits();
  endfunction

  // tc coefficients of which t1 trailing ones; tz < 0: random positions, else exactly tz
  // zeros below the highest coefficient (total_zeros = tz)
  function void make_tc(int kind_sel, int nc_sel, int tc, int t1, int tz);
    int pos  [$];
    int span;
    int p;
    kind = kind_sel;
    span = tz < 0 ? max_num() : tc + tz;
    if (tc > 0) begin
      pos.push_back(tz < 0 ? $urandom_range(tc - 1, span - 1) : span - 1);
      while (pos.size() < tc) begin
        p = $urandom_range(0, pos[0] - 1);
        if (!(p inside {pos})) pos.push_back(p);
      end
    end
    make_at(kind_sel, nc_sel, pos, t1);
  endfunction

  local function void model_bits();
    int n;
    for (int i = 0; i < max_num(); i++) ecut_blk_set(i, lvl[i]);
    n = ecut_blk_run(max_num(), nc);
    if (n < 0) fv_ut_report::fail($sformatf("model cannot code block %0d", seq));
    exp_bits.delete();
    for (int i = 0; i < n; i++) exp_bits.push_back(ecut_blk_bit(i) != 0);
  endfunction

  function void make_block(int kind_sel, int pattern_sel);
    int n;
    int t1;
    raw     = 0;
    kind    = kind_sel;
    pattern = pattern_sel;
    n       = max_num();
    nc      = kind == K_CDC ? -1 : ($urandom_range(0, 9) == 0 ? 16 : $urandom_range(0, 16));
    for (int i = 0; i < 16; i++) lvl[i] = 0;
    case (pattern)
      0: ;  // all zero
      1: for (int i = 0; i < n; i++) if ($urandom_range(0, 99) < 25) lvl[i] = sgn(rand_mag(1));
      2: begin
        // Trailing ones: small levels, then a run of 1 to 5 magnitude-one levels at the end
        t1 = $urandom_range(1, 5);
        for (int i = 0; i < n; i++) if ($urandom_range(0, 99) < 30) lvl[i] = sgn(rand_mag(1));
        for (int i = n - 1, k = 0; i >= 0 && k < t1; i--) begin
          if ($urandom_range(0, 3) != 0) begin
            lvl[i] = sgn(1);
            k++;
          end else begin
            lvl[i] = 0;
          end
        end
      end
      3: for (int i = 0; i < n; i++) lvl[i] = sgn(rand_mag(1));
      4: for (int i = 0; i < n; i++) if ($urandom_range(0, 99) < 60) lvl[i] = sgn(rand_mag(2));
      5: for (int i = 0; i < n; i++) lvl[i] = sgn(LEVEL_MAX);
      6: lvl[$urandom_range(0, n - 1)] = sgn($urandom_range(0, 1) != 0 ? 1 : rand_mag(2));
      default: begin
        // More than 10 coefficients and fewer than three trailing ones (suffixLength 1)
        for (int i = 0; i < n; i++) lvl[i] = sgn(rand_mag($urandom_range(0, 2)));
        lvl[n-1] = sgn($urandom_range(2, 2 + LEVEL_MAX / 4 * $urandom_range(0, 1)));
      end
    endcase
    model_bits();
  endfunction
endclass
