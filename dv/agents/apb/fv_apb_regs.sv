// fv_apb_regs: register access over the APB agent by the names of fv_regs_pkg: addresses of
// global and per-channel registers (FV_CH_BASE + channel * FV_CH_STRIDE + offset), whole-register
// reads and writes, and field reads and read-modify-write field updates by LSB and width (the
// FV_<REG>_<FIELD>_LSB and _W constants).
class fv_apb_regs;

  fv_apb_agent apb;

  function new(fv_apb_agent apb);
    this.apb = apb;
  endfunction

  // Address of a register of channel ch.
  static function bit [31:0] ch_addr(int unsigned ch, bit [15:0] ofs);
    return 32'(FV_CH_BASE) + 32'(ch) * 32'(FV_CH_STRIDE) + 32'(ofs);
  endfunction

  static function bit [31:0] field_mask(int unsigned lsb, int unsigned width);
    bit [32:0] ones = (33'd1 << width) - 33'd1;
    return 32'(ones << lsb);
  endfunction

  static function bit [31:0] field_get(bit [31:0] value, int unsigned lsb, int unsigned width);
    return (value & field_mask(lsb, width)) >> lsb;
  endfunction

  static function bit [31:0] field_set(bit [31:0] value, int unsigned lsb, int unsigned width,
                                       bit [31:0] field);
    bit [31:0] mask = field_mask(lsb, width);
    return (value & ~mask) | ((field << lsb) & mask);
  endfunction

  task write(bit [31:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
    apb.write(addr, data, slverr, strb);
  endtask

  task read(bit [31:0] addr, output bit [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  task read_field(bit [31:0] addr, int unsigned lsb, int unsigned width, output bit [31:0] value,
                  output bit slverr);
    bit [31:0] data;
    apb.read(addr, data, slverr);
    value = field_get(data, lsb, width);
  endtask

  // Read-modify-write of one field; slverr is set when either access failed (the write is not
  // attempted after a failed read).
  task write_field(bit [31:0] addr, int unsigned lsb, int unsigned width, bit [31:0] value,
                   output bit slverr);
    bit [31:0] data;
    apb.read(addr, data, slverr);
    if (slverr) return;
    apb.write(addr, field_set(data, lsb, width, value), slverr);
  endtask

endclass
