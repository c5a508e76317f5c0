// fv_env_rec_emu: the env self-test's stand-in for the frame-end writes of the encoder, written
// from doc/formats.rst: the model's deblocked reconstruction as tiles (luma pixel (i, j) of MB
// (mbx, mby) at REC_Y + 256 (mby W_mb + mbx) + 16 j + i; chroma at REC_C + 128 (mby W_mb + mbx)
// + 16 j + 2 i, Cr at the next byte) and the 32-byte status area of the descriptor. Fault for the
// scoreboard's fault-injection test: flip_x / flip_y (luma coordinates, inside the crop) adds 1
// to that luma pixel.
class fv_env_rec_emu;

  fv_axi_pkg::fv_axi_mem_store store;
  int                          flip_x;
  int                          flip_y;

  function new(fv_axi_pkg::fv_axi_mem_store mem_store);
    store  = mem_store;
    flip_x = -1;
    flip_y = -1;
  endfunction

  function void put8(fv_env_addr_t a, int v);
    store.write_byte(a, 8'(unsigned'(v)));
  endfunction

  // Tiles of the frame the model coded last on channel ch, w_mb x h_mb MBs.
  function void write_recon(int ch, fv_env_addr_t rec_y, fv_env_addr_t rec_c, int w_mb, int h_mb);
    for (int mby = 0; mby < h_mb; mby++) begin
      for (int mbx = 0; mbx < w_mb; mbx++) begin
        int           mb = mby * w_mb + mbx;
        fv_env_addr_t mbaddr = fv_env_addr_t'(mb);
        fv_env_addr_t ty = rec_y + 256 * mbaddr;
        fv_env_addr_t tc = rec_c + 128 * mbaddr;
        for (int j = 0; j < 16; j++) begin
          for (int i = 0; i < 16; i++) begin
            int v = fvm_dpi_recon(ch, 0, 16 * mbx + i, 16 * mby + j, 1);
            int o = 16 * j + i;
            if (16 * mbx + i == flip_x && 16 * mby + j == flip_y) v = (v + 1) & 255;
            put8(ty + fv_env_addr_t'(o), v);
          end
        end
        for (int j = 0; j < 8; j++) begin
          for (int i = 0; i < 8; i++) begin
            int           o = 16 * j + 2 * i;
            fv_env_addr_t a = tc + fv_env_addr_t'(o);
            put8(a, fvm_dpi_recon(ch, 1, 8 * mbx + i, 8 * mby + j, 1));
            put8(a + 1, fvm_dpi_recon(ch, 2, 8 * mbx + i, 8 * mby + j, 1));
          end
        end
      end
    end
  endfunction

  function void put32(fv_env_addr_t a, bit [31:0] v);
    for (int k = 0; k < 4; k++) store.write_byte(a + fv_env_addr_t'(k), v[8*k+:8]);
  endfunction

  // Status area (offsets 0x60 to 0x7F) of a frame that completed with status OK: STAT0 (DONE,
  // code OK), ERR_ADDR, BYTE_COUNT, STAT3 (SLICES, ring index), T_START, T_END, RING_END and the
  // reserved word. The 16-bit and 28-bit fields take the low bits of their arguments.
  function void write_status(fv_env_addr_t desc_addr, int byte_count, int slices, int ring_index,
                             int ring_end, int t_start, int t_end);
    put32(desc_addr + 'h60, 32'h8000_0000);
    put32(desc_addr + 'h64, 32'h0);
    put32(desc_addr + 'h68, unsigned'(byte_count));
    put32(desc_addr + 'h6C, (unsigned'(ring_index) << 16) | (unsigned'(slices) & 32'hFFFF));
    put32(desc_addr + 'h70, unsigned'(t_start));
    put32(desc_addr + 'h74, unsigned'(t_end));
    put32(desc_addr + 'h78, unsigned'(ring_end) & 32'h0FFF_FFFF);
    put32(desc_addr + 'h7C, 32'h0);
  endfunction

endclass
