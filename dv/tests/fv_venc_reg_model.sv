// fv_venc_reg_model: expectations of the register map for the top-level tests, read at run time
// from the register description sw/regs/fv_venc_regs.csv (doc/registers.rst: the single source
// of the map) and the configuration (fv_venc_top_cfg): per register its block, offset, domain,
// lock and full rules, reset value, access masks; per field its position and legal range
// (CH_STREAM.LEVEL_IDC's range and CH_REG_RATE.RATE's 0 or REG_RATE_MIN and above from
// doc/registers.rst, PSLVERR rule 4); the constants and the
// enumerations (FSTAT codes). Fields whose reset is "cfg:<name>" take the configuration's value.
// The generated localparams of rtl/include/fv_regs.vh (through fv_regs_pkg) serve the tests as
// names only: check_generated() compares every one the tests use with the description, and
// cfg.check_spec() the configuration with the specification; every difference, and a
// description that cannot be read, is a message in msgs, which the tests report as failures.
// +fv_flip_rst=<address in hex>:<bit> inverts one expected reset bit, so that a run can show
// that the reset check catches a wrong value.
class fv_venc_reg_model;

  // Domains, numbered as the description's generator numbers them (checked against fv_regs.vh)
  localparam int DomApb = 0;
  localparam int DomShadow = 1;
  localparam int DomCore = 2;

  typedef struct {
    string     name;
    bit        chan;     // 1: channel register (offset inside the channel block)
    bit [15:0] ofs;
    int        dom;      // DomApb, DomShadow, DomCore
    bit        lock;
    bit        full;
    bit [31:0] rst;
    bit [31:0] romask;
    bit [31:0] rwmask;
    bit [31:0] w1cmask;
    bit [31:0] w1smask;
    bit [31:0] womask;
  } reg_t;

  // A field with a legal range (doc/registers.rst, PSLVERR rule on legal values)
  typedef struct {
    string       reg_name;
    int unsigned lsb;
    int unsigned width;
    int          min;
    int          max;
    bit          is_signed;
    bit          zero_ok;    // 0 is legal too (below min)
  } range_t;

  typedef struct {
    int unsigned lsb;
    int unsigned width;
  } field_t;

  fv_venc_top_cfg cfg;
  string path;
  reg_t regs[$];
  range_t ranges[$];
  field_t fields[string];  // "REG.FIELD"
  longint consts[string];  // CONST rows
  int enums[string];  // "GROUP.NAME" of the ENUM rows
  string msgs[$];  // differences and problems found while building the map
  int unsigned n_cmp;  // registers compared with fv_regs.vh
  bit [31:0] flip_addr;
  int flip_bit;

  function new(fv_venc_top_cfg cfg, string path = "sw/regs/fv_venc_regs.csv");
    string flip;
    int    colon;
    this.cfg  = cfg;
    this.path = path;
    n_cmp     = 0;
    flip_addr = '1;
    flip_bit  = -1;
    if ($value$plusargs("fv_flip_rst=%s", flip)) begin
      colon = -1;
      for (int i = 0; i < flip.len(); i++) if (flip[i] == ":") colon = i;
      if (colon > 0) begin
        flip_addr = flip.substr(0, colon - 1).atohex();
        flip_bit  = flip.substr(colon + 1, flip.len() - 1).atoi();
      end
    end
    load_csv();
    if (regs.size() != 0) check_generated();
    cfg.check_spec(msgs);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reading the description
  // ---------------------------------------------------------------------------------------------
  // Split one CSV line into fields (double-quoted fields may hold commas).
  static function void csv_split(string line, ref string f[$]);
    string cur = "";
    bit    quoted = 1'b0;
    f.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "\"") quoted = !quoted;
      else if (c == "," && !quoted) begin
        f.push_back(cur);
        cur = "";
      end else if (c != 8'd10 && c != 8'd13) cur = {cur, string'(c)};
    end
    f.push_back(cur);
  endfunction

  // A number of the description: decimal (optionally negative) or 0x hexadecimal.
  static function longint csv_num(string v);
    if (v.len() > 2 && (v.substr(0, 1) == "0x" || v.substr(0, 1) == "0X"))
      return longint'(v.substr(2, v.len() - 1).atohex());
    if (v.len() > 1 && v[0] == "-") return -longint'(v.substr(1, v.len() - 1).atoi());
    return longint'(v.atoi());
  endfunction

  // Reset value of a field: a number, or cfg:<name> or cfg:<name>/<divisor>.
  function longint field_reset(string reg_name, string v);
    string       cname;
    longint      div = 1;
    bit          found;
    int unsigned val;
    if (!(v.len() > 4 && v.substr(0, 3) == "cfg:")) return csv_num(v);
    cname = v.substr(4, v.len() - 1);
    for (int i = 0; i < cname.len(); i++)
    if (cname[i] == "/") begin
      div   = csv_num(cname.substr(i + 1, cname.len() - 1));
      cname = cname.substr(0, i - 1);
      break;
    end
    val = cfg.value(cname, found);
    if (!found || div <= 0) begin
      msgs.push_back($sformatf("%s: unknown configuration reset value %s", reg_name, v));
      return 0;
    end
    return longint'(val) / div;
  endfunction

  function void add_range(string reg_name, int unsigned lsb, int unsigned width, int min, int max,
                          bit zero_ok = 1'b0);
    range_t r;
    r.reg_name  = reg_name;
    r.lsb       = lsb;
    r.width     = width;
    r.min       = min;
    r.max       = max;
    r.is_signed = (min < 0);
    r.zero_ok   = zero_ok;
    ranges.push_back(r);
  endfunction

  // Range a..b of the description's column range.
  function void parse_range(string reg_name, int unsigned lsb, int unsigned width, string v);
    for (int i = 0; i + 1 < v.len(); i++)
    if (v.substr(i, i + 1) == "..") begin
      add_range(reg_name, lsb, width, int'(csv_num(v.substr(0, i - 1))), int'(csv_num(
                v.substr(i + 2, v.len() - 1))));
      return;
    end
    msgs.push_back($sformatf("%s field at bit %0d: unreadable range %s", reg_name, lsb, v));
  endfunction

  function void load_csv();
    int    fd;
    string line;
    string f    [$];
    int    cur;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      msgs.push_back({"cannot read the register description ", path});
      return;
    end
    cur = -1;
    while ($fgets(
      line, fd
    ) > 0) begin
      csv_split(line, f);
      if (f.size() < 12) continue;
      case (f[0])
        "CONST": consts[f[2]] = csv_num(f[7]);
        "ENUM":  enums[{f[1], ".", f[2]}] = int'(csv_num(f[7]));
        "REG": begin
          reg_t r;
          r.name = f[2];
          r.chan = (f[1] == "channel");
          r.ofs  = 16'(csv_num(f[3]));
          case (f[8])
            "apb":    r.dom = DomApb;
            "shadow": r.dom = DomShadow;
            "core":   r.dom = DomCore;
            default: begin
              r.dom = -1;
              msgs.push_back($sformatf("%s: unknown domain %s", r.name, f[8]));
            end
          endcase
          r.lock    = (f[9] == "lock");
          r.full    = (f[9] == "full");
          r.rst     = 0;
          r.romask  = 0;
          r.rwmask  = 0;
          r.w1cmask = 0;
          r.w1smask = 0;
          r.womask  = 0;
          regs.push_back(r);
          cur = regs.size() - 1;
        end
        "FIELD": begin
          int unsigned        msb = int'(csv_num(f[4]));
          int unsigned        lsb = int'(csv_num(f[5]));
          bit          [31:0] m;
          field_t             fl;
          if (cur < 0 || msb < lsb || msb > 31) begin
            msgs.push_back({"field outside a register or with bad bits: ", line});
            continue;
          end
          m = 32'(((33'd1 << (msb - lsb + 1)) - 33'd1) << lsb);
          case (f[6])
            "RO": regs[cur].romask |= m;
            "RW": regs[cur].rwmask |= m;
            "W1C": regs[cur].w1cmask |= m;
            "W1S": regs[cur].w1smask |= m;
            "WO": regs[cur].womask |= m;
            default:
            msgs.push_back($sformatf("%s.%s: unknown access %s", regs[cur].name, f[2], f[6]));
          endcase
          regs[cur].rst |= 32'(field_reset(regs[cur].name, f[7]) << lsb) & m;
          fl.lsb                              = lsb;
          fl.width                            = msb - lsb + 1;
          fields[{regs[cur].name, ".", f[2]}] = fl;
          if (f[10] != "") parse_range(regs[cur].name, lsb, msb - lsb + 1, f[10]);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    if (regs.size() == 0) msgs.push_back({"no register in ", path});
    // CH_STREAM.LEVEL_IDC: legal from the configuration's lowest level to 52
    if (fields.exists("CH_STREAM.LEVEL_IDC"))
      add_range("CH_STREAM", fields["CH_STREAM.LEVEL_IDC"].lsb, fields["CH_STREAM.LEVEL_IDC"].width,
                int'(cfg.level_min), 52);
    else msgs.push_back({"no field CH_STREAM.LEVEL_IDC in ", path});
    // CH_REG_RATE.RATE: 0 (regulator off) or REG_RATE_MIN to the field's maximum
    if (fields.exists("CH_REG_RATE.RATE") && consts.exists("REG_RATE_MIN"))
      add_range("CH_REG_RATE", fields["CH_REG_RATE.RATE"].lsb, fields["CH_REG_RATE.RATE"].width,
                int'(consts["REG_RATE_MIN"]), (1 << fields["CH_REG_RATE.RATE"].width) - 1, 1'b1);
    else msgs.push_back({"no field CH_REG_RATE.RATE or constant REG_RATE_MIN in ", path});
    // CTRL.FME_EN reads 0 in a configuration without the fractional unit
    if (cfg.fme_en == 0 && fields.exists("CTRL.FME_EN"))
      foreach (regs[i]) if (regs[i].name == "CTRL") regs[i].rst[fields["CTRL.FME_EN"].lsb] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The generated localparams the tests use as names, against the description
  // ---------------------------------------------------------------------------------------------
  function bit has(string name);
    foreach (regs[i]) if (regs[i].name == name) return 1'b1;
    return 1'b0;
  endfunction

  function void cmp_reg(string name, bit [15:0] ofs, int dom, int lock, int full, bit chk_rst,
                        bit [31:0] rst, bit [31:0] romask, bit [31:0] rwmask, bit [31:0] w1cmask,
                        bit [31:0] w1smask, bit [31:0] womask);
    reg_t r;
    n_cmp++;
    if (!has(name)) begin
      msgs.push_back({name, ": in fv_regs.vh, not in the description"});
      return;
    end
    r = get(name);
    if (r.ofs != ofs || r.dom != dom || r.lock != (lock != 0) || r.full != (full != 0))
      msgs.push_back($sformatf(
                     "%s: offset, domain or rule differ between %s and fv_regs.vh", name, path));
    if (r.romask != romask || r.rwmask != rwmask || r.w1cmask != w1cmask ||
        r.w1smask != w1smask || r.womask != womask)
      msgs.push_back($sformatf("%s: access masks differ between %s and fv_regs.vh", name, path));
    if (chk_rst && (name != "CTRL" || cfg.fme_en != 0) && r.rst != rst)
      msgs.push_back($sformatf(
                     "%s: reset value 0x%08h in %s, 0x%08h in fv_regs.vh", name, r.rst, path, rst));
  endfunction

  function void cmp_field(string name, int lsb, int width);
    if (!fields.exists(name)) msgs.push_back({name, ": in fv_regs.vh, not in the description"});
    else if (fields[name].lsb != lsb || fields[name].width != width)
      msgs.push_back($sformatf(
                     "%s: bits %0d+:%0d in %s, %0d+:%0d in fv_regs.vh",
                     name,
                     fields[name].lsb,
                     fields[name].width,
                     path,
                     lsb,
                     width
                     ));
  endfunction

  function void cmp_range(string reg_name, string fld, int min, int max);
    bit found = 1'b0;
    if (!fields.exists({reg_name, ".", fld})) return;
    foreach (ranges[i])
    if (ranges[i].reg_name == reg_name && ranges[i].lsb == fields[{reg_name, ".", fld}].lsb) begin
      found = 1'b1;
      if (ranges[i].min != min || ranges[i].max != max)
        msgs.push_back($sformatf(
                       "%s.%s: range %0d..%0d in %s, %0d..%0d in fv_regs.vh",
                       reg_name,
                       fld,
                       ranges[i].min,
                       ranges[i].max,
                       path,
                       min,
                       max
                       ));
    end
    if (!found) msgs.push_back({reg_name, ".", fld, ": range in fv_regs.vh, not in ", path});
  endfunction

  function void cmp_num(string name, longint desc, longint gen);
    if (desc != gen)
      msgs.push_back($sformatf("%s: %0d in %s, %0d in fv_regs.vh", name, desc, path, gen));
  endfunction

  `define FV_TB_R(N) \
  cmp_reg(`"N`", fv_regs_pkg::FV_``N``_OFS, fv_regs_pkg::FV_``N``_DOM, \
          fv_regs_pkg::FV_``N``_LOCK, fv_regs_pkg::FV_``N``_FULL, 1'b1, \
          fv_regs_pkg::FV_``N``_RST, \
          fv_regs_pkg::FV_``N``_ROMASK, fv_regs_pkg::FV_``N``_RWMASK, \
          fv_regs_pkg::FV_``N``_W1CMASK, fv_regs_pkg::FV_``N``_W1SMASK, \
          fv_regs_pkg::FV_``N``_WOMASK)
  `define FV_TB_CFG_REG(N) \
  cmp_reg(`"N`", fv_regs_pkg::FV_``N``_OFS, fv_regs_pkg::FV_``N``_DOM, \
          fv_regs_pkg::FV_``N``_LOCK, fv_regs_pkg::FV_``N``_FULL, 1'b0, 0, \
          fv_regs_pkg::FV_``N``_ROMASK, fv_regs_pkg::FV_``N``_RWMASK, \
          fv_regs_pkg::FV_``N``_W1CMASK, fv_regs_pkg::FV_``N``_W1SMASK, \
          fv_regs_pkg::FV_``N``_WOMASK)
  `define FV_TB_FIELD(R, F) \
  cmp_field(`"R.F`", fv_regs_pkg::FV_``R``_``F``_LSB, fv_regs_pkg::FV_``R``_``F``_W)
  `define FV_TB_RANGE(R, F) \
  cmp_range(`"R`", `"F`", fv_regs_pkg::FV_``R``_``F``_MIN, fv_regs_pkg::FV_``R``_``F``_MAX)
  `define FV_TB_ENUM(G, N) \
  cmp_num(`"G.N`", longint'(enum_value(`"G`", `"N`")), longint'(fv_regs_pkg::FV_``G``_``N``))

  function void check_generated();
    cmp_num("FV_DOM_APB", longint'(DomApb), longint'(fv_regs_pkg::FV_DOM_APB));
    cmp_num("FV_DOM_SHADOW", longint'(DomShadow), longint'(fv_regs_pkg::FV_DOM_SHADOW));
    cmp_num("FV_DOM_CORE", longint'(DomCore), longint'(fv_regs_pkg::FV_DOM_CORE));
    cmp_num("CH_BASE", const_value("CH_BASE"), longint'(fv_regs_pkg::FV_CH_BASE));
    cmp_num("CH_STRIDE", const_value("CH_STRIDE"), longint'(fv_regs_pkg::FV_CH_STRIDE));
    cmp_num("MAX_WAIT_STATES", const_value("MAX_WAIT_STATES"),
            longint'(fv_regs_pkg::FV_MAX_WAIT_STATES));
    cmp_num("WAIT_CORE_CYCLES", const_value("WAIT_CORE_CYCLES"),
            longint'(fv_regs_pkg::FV_WAIT_CORE_CYCLES));
    cmp_num("WAIT_PCLK_CYCLES", const_value("WAIT_PCLK_CYCLES"),
            longint'(fv_regs_pkg::FV_WAIT_PCLK_CYCLES));
    cmp_num("APB_ADDR_W", const_value("APB_ADDR_W"), longint'(fv_regs_pkg::FV_APB_ADDR_W));
    cmp_num("REG_RATE_MIN", const_value("REG_RATE_MIN"), longint'(fv_regs_pkg::FV_REG_RATE_MIN));
    cmp_num("ID_VALUE", const_value("ID_VALUE"), longint'(fv_regs_pkg::FV_ID_VALUE));
    `FV_TB_ENUM(FSTAT, OK);
    `FV_TB_ENUM(FSTAT, BUS_ERROR);
    `FV_TB_ENUM(FSTAT, ABORTED);
    `FV_TB_ENUM(FSTAT, BAD_DESCRIPTOR);
    `FV_TB_ENUM(FSTAT, NEED_IDR);
    // Global block
    `FV_TB_R(ID);
    `FV_TB_R(VERSION);
    `FV_TB_CFG_REG(CFG0);
    `FV_TB_CFG_REG(CFG1);
    `FV_TB_CFG_REG(CFG2);
    `FV_TB_CFG_REG(CFG3);
    `FV_TB_CFG_REG(CFG4);
    `FV_TB_R(CTRL);
    `FV_TB_R(GSTATUS);
    `FV_TB_R(TIMER);
    `FV_TB_R(TIMER_PRESCALE);
    `FV_TB_R(IRQ_SUMMARY);
    // Channel block
    `FV_TB_R(CH_CTRL);
    `FV_TB_R(CH_STATUS);
    `FV_TB_R(CH_ABORT);
    `FV_TB_R(CH_CLASS);
    `FV_TB_R(CH_DL_POLICY);
    `FV_TB_R(CH_WRR_WEIGHT);
    `FV_TB_R(CH_QOS);
    `FV_TB_R(CH_DESC_BASE_LO);
    `FV_TB_R(CH_DESC_BASE_HI);
    `FV_TB_R(CH_DESC_SIZE);
    `FV_TB_R(CH_DESC_HEAD);
    `FV_TB_R(CH_DESC_TAIL);
    `FV_TB_R(CH_STG_BASE_LO);
    `FV_TB_R(CH_STG_BASE_HI);
    `FV_TB_R(CH_STG_SLOT_SIZE);
    `FV_TB_R(CH_STG_SLOT_CNT);
    `FV_TB_R(CH_SAVE_BASE_LO);
    `FV_TB_R(CH_SAVE_BASE_HI);
    `FV_TB_R(CH_BS_BASE_LO);
    `FV_TB_R(CH_BS_BASE_HI);
    `FV_TB_R(CH_BS_SIZE);
    `FV_TB_R(CH_BS_WR_PTR);
    `FV_TB_R(CH_BS_RD_PTR);
    `FV_TB_R(CH_STREAM);
    `FV_TB_R(CH_REG_RATE);
    `FV_TB_R(CH_REG_DEPTH);
    `FV_TB_R(CH_RC_MODE);
    `FV_TB_R(CH_RC_QP);
    `FV_TB_R(CH_RC_QP_LIMIT);
    `FV_TB_R(CH_RC_TGT_MB_I);
    `FV_TB_R(CH_RC_TGT_MB_P);
    `FV_TB_R(CH_RC_TGT_MB_B);
    `FV_TB_R(CH_RC_GAIN);
    `FV_TB_R(CH_ERR_ADDR_LO);
    `FV_TB_R(CH_ERR_ADDR_HI);
    `FV_TB_R(CH_ERR_INFO);
    `FV_TB_R(CH_REF_BYTES);
    `FV_TB_R(CH_DL_MISS);
    `FV_TB_R(CH_INT_STATUS);
    `FV_TB_R(CH_INT_ENABLE);
    `FV_TB_R(CH_INT_SET);
    if (regs.size() != n_cmp)
      msgs.push_back(
        $sformatf("%0d registers in %s, %0d compared with fv_regs.vh", regs.size(), path, n_cmp));
    // Fields the tests name
    `FV_TB_FIELD(CFG0, NUM_CH);
    `FV_TB_FIELD(CTRL, EN);
    `FV_TB_FIELD(CTRL, IRQ_EN);
    `FV_TB_FIELD(CTRL, FME_EN);
    `FV_TB_FIELD(CTRL, SOFT_RST);
    `FV_TB_FIELD(IRQ_SUMMARY, PEND);
    `FV_TB_FIELD(IRQ_SUMMARY, RAW);
    `FV_TB_FIELD(CH_CTRL, EN);
    `FV_TB_FIELD(CH_STATUS, BUSY);
    `FV_TB_FIELD(CH_STATUS, NEED_IDR);
    `FV_TB_FIELD(CH_STATUS, RING_STALL);
    `FV_TB_FIELD(CH_STATUS, DESC_EMPTY);
    `FV_TB_FIELD(CH_STATUS, PREEMPTED);
    `FV_TB_FIELD(CH_STATUS, LAST_STATUS);
    `FV_TB_FIELD(CH_STATUS, LAST_DESC);
    `FV_TB_FIELD(CH_STREAM, LEVEL_IDC);
    `FV_TB_FIELD(CH_STREAM, SLICE_H);
    `FV_TB_FIELD(CH_RC_QP_LIMIT, QP_MIN);
    `FV_TB_FIELD(CH_RC_QP_LIMIT, QP_MAX);
    `FV_TB_FIELD(CH_ERR_INFO, CLIENT);
    `FV_TB_FIELD(CH_ERR_INFO, RESP);
    `FV_TB_FIELD(CH_ERR_INFO, WRITE);
    `FV_TB_FIELD(CH_ERR_INFO, VALID);
    `FV_TB_FIELD(CH_INT_STATUS, SLICE_DONE);
    `FV_TB_FIELD(CH_INT_STATUS, FRAME_DONE);
    `FV_TB_FIELD(CH_INT_STATUS, FRAME_ERR);
    `FV_TB_FIELD(CH_INT_STATUS, ABORT_DONE);
    `FV_TB_FIELD(CH_INT_STATUS, RING_STALL);
    `FV_TB_FIELD(CH_INT_STATUS, DESC_EMPTY);
    // Legal ranges of the description
    `FV_TB_RANGE(CH_CLASS, CLASS);
    `FV_TB_RANGE(CH_WRR_WEIGHT, QUANTUM);
    `FV_TB_RANGE(CH_STREAM, CHROMA_QP_OFS);
    `FV_TB_RANGE(CH_STREAM, SLICE_H);
    `FV_TB_RANGE(CH_RC_MODE, MODE);
    `FV_TB_RANGE(CH_RC_QP, QP_I);
    `FV_TB_RANGE(CH_RC_QP, QP_P);
    `FV_TB_RANGE(CH_RC_QP, QP_B);
    `FV_TB_RANGE(CH_RC_QP_LIMIT, QP_MIN);
    `FV_TB_RANGE(CH_RC_QP_LIMIT, QP_MAX);
    `FV_TB_RANGE(CH_RC_QP_LIMIT, DQP_ROW);
    if (ranges.size() != 13)
      msgs.push_back(
        $sformatf(
        "%0d legal ranges (LEVEL_IDC and CH_REG_RATE included), 13 expected", ranges.size()));
  endfunction

  `undef FV_TB_CFG_REG
  `undef FV_TB_R
  `undef FV_TB_FIELD
  `undef FV_TB_RANGE
  `undef FV_TB_ENUM

  // ---------------------------------------------------------------------------------------------
  // Access to the map
  // ---------------------------------------------------------------------------------------------
  // Register by name; fatal when the name is not in the map.
  function reg_t get(string name);
    foreach (regs[i]) if (regs[i].name == name) return regs[i];
    $fatal(1, "fv_venc_reg_model: no register %s in %s", name, path);
  endfunction

  function longint const_value(string name);
    if (!consts.exists(name)) begin
      msgs.push_back({"no constant ", name, " in ", path});
      return 0;
    end
    return consts[name];
  endfunction

  // Code of an enumeration row (for example FSTAT, BAD_DESCRIPTOR).
  function int enum_value(string group, string name);
    if (!enums.exists({group, ".", name})) begin
      msgs.push_back({"no enumeration value ", group, ".", name, " in ", path});
      return -1;
    end
    return enums[{group, ".", name}];
  endfunction

  // Position of a field "REG.FIELD"; fatal when it is not in the description.
  function int unsigned lsb(string name);
    if (!fields.exists(name)) $fatal(1, "fv_venc_reg_model: no field %s in %s", name, path);
    return fields[name].lsb;
  endfunction

  // The one-bit mask of a field "REG.FIELD" (its lowest bit).
  function bit [31:0] bit_of(string name);
    return 32'd1 << lsb(name);
  endfunction

  // Byte address of a register (ch ignored for global registers).
  function bit [31:0] addr(reg_t r, int unsigned ch = 0);
    if (!r.chan) return 32'(r.ofs);
    return 32'(const_value("CH_BASE")) + 32'(ch) * 32'(const_value("CH_STRIDE")) + 32'(r.ofs);
  endfunction

  function bit [31:0] addr_of(string name, int unsigned ch = 0);
    return addr(get(name), ch);
  endfunction

  // Expected reset value at an address, with the optional flipped bit.
  function bit [31:0] reset_value(reg_t r, bit [31:0] at);
    bit [31:0] v = r.rst;
    if (at == flip_addr && flip_bit >= 0 && flip_bit < 32) v[flip_bit] = ~v[flip_bit];
    return v;
  endfunction

  // Bits that a read returns (every field; WO fields read zero).
  function bit [31:0] read_mask(reg_t r);
    return r.romask | r.rwmask | r.w1cmask | r.w1smask;
  endfunction

  // A register whose fields are all RO: a write gives PSLVERR.
  function bit all_ro(reg_t r);
    return (r.rwmask | r.w1cmask | r.w1smask | r.womask) == 0;
  endfunction

  function bit has_ranges(reg_t r);
    foreach (ranges[i]) if (ranges[i].reg_name == r.name) return 1'b1;
    return 1'b0;
  endfunction

  static function int field_value(bit [31:0] v, int unsigned lsb, int unsigned width,
                                  bit is_signed);
    bit [31:0] u = 32'((33'(v) >> lsb) & ((33'd1 << width) - 33'd1));
    if (is_signed && u[width-1]) return int'(u) - (1 << width);
    return int'(u);
  endfunction

  // Every legal-range field of the register holds a legal value in v (field ranges only;
  // the cross-register and QP_MIN <= QP_MAX rules are the caller's).
  function bit in_range(reg_t r, bit [31:0] v);
    foreach (ranges[i]) begin
      if (ranges[i].reg_name != r.name) continue;
      begin
        int f = field_value(v, ranges[i].lsb, ranges[i].width, ranges[i].is_signed);
        if (ranges[i].zero_ok && f == 0) continue;
        if (f < ranges[i].min || f > ranges[i].max) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A random write value whose range fields are legal (other bits, reserved ones included,
  // random); CH_RC_QP_LIMIT also keeps QP_MIN <= QP_MAX.
  function bit [31:0] random_legal(reg_t r);
    bit [31:0] v = $urandom;
    foreach (ranges[i]) begin
      if (ranges[i].reg_name != r.name) continue;
      begin
        int        f = $urandom_range(ranges[i].max - ranges[i].min) + ranges[i].min;
        bit [31:0] m = 32'(((33'd1 << ranges[i].width) - 33'd1) << ranges[i].lsb);
        v = (v & ~m) | ((32'(f) << ranges[i].lsb) & m);
      end
    end
    if (r.name == "CH_RC_QP_LIMIT") begin
      int unsigned lmin = lsb("CH_RC_QP_LIMIT.QP_MIN");
      int unsigned lmax = lsb("CH_RC_QP_LIMIT.QP_MAX");
      int          qmin = field_value(v, lmin, 6, 1'b0);
      int          qmax = field_value(v, lmax, 6, 1'b0);
      if (qmin > qmax) begin
        v[lmin+:6] = 6'(qmax);
        v[lmax+:6] = 6'(qmin);
      end
    end
    return v;
  endfunction

  // An illegal value of a range field (below min or above max, when the field width allows
  // one), or -99999 when every value of the field is legal.
  function int illegal_value(range_t f);
    int lo = f.is_signed ? -(1 << (f.width - 1)) : (f.zero_ok ? 1 : 0);
    int hi = f.is_signed ? (1 << (f.width - 1)) - 1 : (1 << f.width) - 1;
    int cand                                                             [$];
    if (f.min > lo) begin
      cand.push_back(lo);
      cand.push_back(f.min - 1);
    end
    if (f.max < hi) begin
      cand.push_back(hi);
      cand.push_back(f.max + 1);
    end
    if (cand.size() == 0) return -99999;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

endclass
