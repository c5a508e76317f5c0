// fv_env_producer: frame producer of the top-level environment. Makes source frames (ffmpeg's
// lavfi generators through fv_env_ffmpeg, raw yuv420p files in the test's build folder, or the
// moving textures of fv_env_texture), places them in the AXI memory model as NV12 or I420 with
// stride and crop (fv_env_layout, doc/formats.rst source picture), hands the reference model the
// same memory image, writes descriptors into each channel's descriptor ring and rings the
// doorbell (CH_DESC_HEAD) through the APB register access class (fv_apb_regs); it also reads
// CH_DESC_TAIL and CH_BS_WR_PTR and writes CH_BS_RD_PTR, the software side of both rings.
// Only the frame's own samples are written: line padding and the space between planes stay
// unwritten, so the memory model counts any read of them (fv_axi_mem_store.uninit_reads).
// Waiver: the environment's classes are a library of which each test uses a part; slang reports
// the methods and constructors that other tests call as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-class-method"
`pragma diagnostic ignore="-Wunused-constructor"
// verilog_format: on
class fv_env_producer;

  fv_axi_pkg::fv_axi_mem_store store;
  fv_apb_pkg::fv_apb_regs      regs;
  string                       work_dir;
  // Descriptor ring per channel: base address, entries, HEAD kept by software.
  fv_env_addr_t                desc_base[int];
  int                          desc_n[int];
  int                          desc_head[int];
  int unsigned                 n_frames_placed;

  // reg_access may be null when no doorbell is rung (model-only use).
  function new(fv_axi_pkg::fv_axi_mem_store mem_store, fv_apb_pkg::fv_apb_regs reg_access,
               string work_folder);
    store           = mem_store;
    regs            = reg_access;
    work_dir        = work_folder;
    n_frames_placed = 0;
  endfunction

  // 32-bit FNV-1a hash of a string (names the file of a filter chain).
  static function bit [31:0] str_hash(string text);
    bit [31:0] v = 32'h811C_9DC5;
    for (int i = 0; i < text.len(); i++) v = (v ^ 32'(unsigned'(text[i]))) * 32'h0100_0193;
    return v;
  endfunction

  // Raw file of frames from a lavfi source in the work folder; "" when ffmpeg failed.
  function string lavfi_file(string source, int w, int h, int frames, string filters = "");
    string path;
    path = $sformatf("%s/src_%s_%0dx%0d_%0d.yuv", work_dir, source, w, h, frames);
    if (filters != "") begin
      path = $sformatf("%s/src_%s_%0dx%0d_%0d_%08h.yuv", work_dir, source, w, h, frames,
                       str_hash(filters));
    end
    if (fv_env_ffmpeg::make_source(source, w, h, frames, path, filters) != 0) return "";
    return path;
  endfunction

  // Frame index of a raw yuv420p file of w x h; null when the file is short or missing.
  function fv_env_frame file_frame(string path, int w, int h, int index);
    fv_env_frame f = new(w, h);
    if (f.read_file(path, index) != 0) return null;
    return f;
  endfunction

  // Writes the frame's samples at the layout's addresses.
  function void place(fv_env_frame f, fv_env_layout l);
    for (int row = 0; row < f.height; row++) begin
      for (int col = 0; col < f.width; col++)
      store.write_byte(l.y_addr(col, row), f.get(0, col, row));
    end
    for (int row = 0; row < f.height / 2; row++) begin
      for (int col = 0; col < f.width / 2; col++) begin
        store.write_byte(l.cb_addr(col, row), f.get(1, col, row));
        store.write_byte(l.cr_addr(col, row), f.get(2, col, row));
      end
    end
    n_frames_placed++;
  endfunction

  // Loads the memory image of the layout's crop rectangle into the model's source of channel ch
  // (fvm_dpi_src_begin with the layout's pitches, then every sample the encoder fetches, read
  // back from the memory model). Returns 0, or the number of failed model calls.
  function int load_model(int ch, fv_env_layout l);
    int fails = 0;
    fails += int'(fvm_dpi_src_begin(
      ch, l.y_stride, l.c_stride, int'(l.nv12), l.crop_x, l.crop_y, l.crop_w, l.crop_h
    ) != 0);
    for (int row = l.crop_y; row < l.crop_y + l.crop_h; row++) begin
      for (int col = l.crop_x; col < l.crop_x + l.crop_w; col++) begin
        fails += int'(fvm_dpi_src_byte(ch, 0, row * l.y_stride + col,
                                       int'(store.read_byte(l.y_addr(col, row)))) != 0);
      end
    end
    for (int row = l.crop_y / 2; row < (l.crop_y + l.crop_h) / 2; row++) begin
      for (int col = l.crop_x / 2; col < (l.crop_x + l.crop_w) / 2; col++) begin
        int o = l.nv12 ? row * l.c_stride + 2 * col : row * l.c_stride + col;
        int cb = int'(store.read_byte(l.cb_addr(col, row)));
        int cr = int'(store.read_byte(l.cr_addr(col, row)));
        fails += int'(fvm_dpi_src_byte(ch, 1, o, cb) != 0);
        if (l.nv12) fails += int'(fvm_dpi_src_byte(ch, 1, o + 1, cr) != 0);
        else fails += int'(fvm_dpi_src_byte(ch, 2, o, cr) != 0);
      end
    end
    return fails;
  endfunction

  // Descriptor ring of channel ch (CH_DESC_BASE, CH_DESC_SIZE); HEAD starts at 0, as after a
  // write of CH_DESC_SIZE.
  function void set_ring(int ch, fv_env_addr_t base, int entries);
    desc_base[ch] = base;
    desc_n[ch]    = entries;
    desc_head[ch] = 0;
  endfunction

  function fv_env_addr_t desc_addr(int ch, int index);
    return desc_base[ch] + fv_env_addr_t'(FV_DSC_BYTES) * fv_env_addr_t'(index);
  endfunction

  // Free entries for a TAIL value (doc/registers.rst, doorbell sequence).
  function int free_entries(int ch, int tail);
    return (tail - desc_head[ch] - 1 + desc_n[ch]) % desc_n[ch];
  endfunction

  // Writes the descriptor at HEAD and advances HEAD (not yet the register). Returns the ring
  // index written, or -1 when the ring is full for this TAIL.
  function int push_desc(int ch, fv_env_desc d, int tail);
    bit [7:0] b   [$];
    int       idx;
    if (!desc_n.exists(ch) || free_entries(ch, tail) == 0) return -1;
    idx = desc_head[ch];
    d.to_bytes(b);
    store.write_bytes(desc_addr(ch, idx), b);
    desc_head[ch] = (idx + 1) % desc_n[ch];
    return idx;
  endfunction

  // Doorbell: CH_DESC_HEAD = HEAD, all strobes.
  task doorbell(int ch, output bit slverr);
    regs.write(fv_apb_pkg::fv_apb_regs::ch_addr(unsigned'(ch), FV_CH_DESC_HEAD_OFS),
               unsigned'(desc_head[ch]), slverr);
  endtask

  // Software side of channel ch's bitstream ring: CH_BS_WR_PTR (published by hardware) and
  // CH_BS_RD_PTR (consumed up to), whole-register accesses.
  task read_bs_wr_ptr(int ch, output int wr_ptr, output bit slverr);
    bit [31:0] v;
    regs.read(fv_apb_pkg::fv_apb_regs::ch_addr(unsigned'(ch), FV_CH_BS_WR_PTR_OFS), v, slverr);
    wr_ptr = int'(fv_apb_pkg::fv_apb_regs::field_get(v, unsigned'(FV_CH_BS_WR_PTR_PTR_LSB),
                                                     unsigned'(FV_CH_BS_WR_PTR_PTR_W)));
  endtask

  task write_bs_rd_ptr(int ch, int rd_ptr, output bit slverr);
    regs.write(fv_apb_pkg::fv_apb_regs::ch_addr(unsigned'(ch), FV_CH_BS_RD_PTR_OFS),
               unsigned'(rd_ptr), slverr);
  endtask

  // CH_DESC_TAIL of channel ch.
  task read_tail(int ch, output int tail, output bit slverr);
    bit [31:0] v;
    regs.read(fv_apb_pkg::fv_apb_regs::ch_addr(unsigned'(ch), FV_CH_DESC_TAIL_OFS), v, slverr);
    tail = int'(v & 32'hFFFF);
  endtask

endclass

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
