// fv_common_bind: binds the common-cell checkers to every instance of each cell.
bind fv_fifo_sync fv_fifo_sync_chk #(
  .WIDTH  (WIDTH),
  .DEPTH  (DEPTH),
  .OUT_REG(OUT_REG),
  .LEVEL_W(LEVEL_W)
) u_fv_fifo_sync_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .level    (level)
);

bind fv_fifo_async fv_fifo_async_chk #(
  .WIDTH      (WIDTH),
  .DEPTH      (DEPTH),
  .SYNC_STAGES(SYNC_STAGES),
  .LEVEL_W    (LEVEL_W),
  .PW         (PW)
) u_fv_fifo_async_chk (
  .wr_clk       (wr_clk),
  .wr_rst_n     (wr_rst_n),
  .wr_valid     (wr_valid),
  .wr_ready     (wr_ready),
  .wr_data      (wr_data),
  .wr_level     (wr_level),
  .wr_bin_q     (wr_bin_q),
  .wr_gray_q    (wr_gray_q),
  .rd_wr_gray_s2(rd_wr_gray_s2),
  .rd_clk       (rd_clk),
  .rd_rst_n     (rd_rst_n),
  .rd_valid     (rd_valid),
  .rd_ready     (rd_ready),
  .rd_data      (rd_data),
  .rd_level     (rd_level),
  .rd_bin_q     (rd_bin_q),
  .rd_gray_q    (rd_gray_q),
  .wr_rd_gray_s2(wr_rd_gray_s2)
);

bind fv_sync_handshake fv_sync_handshake_chk #(
  .WIDTH(WIDTH)
) u_fv_sync_handshake_chk (
  .src_clk    (src_clk),
  .src_rst_n  (src_rst_n),
  .src_valid  (src_valid),
  .src_ready  (src_ready),
  .src_data   (src_data),
  .src_data_q (src_data_q),
  .dst_clk    (dst_clk),
  .dst_rst_n  (dst_rst_n),
  .dst_valid  (dst_valid),
  .dst_ready  (dst_ready),
  .dst_data   (dst_data),
  .dst_capture(dst_capture)
);

bind fv_skid fv_skid_chk #(
  .WIDTH(WIDTH)
) u_fv_skid_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .in_valid        (in_valid),
  .in_ready        (in_ready),
  .in_data         (in_data),
  .out_valid       (out_valid),
  .out_ready       (out_ready),
  .out_data        (out_data),
  .skd_out_valid_q (skd_out_valid_q),
  .skd_skid_valid_q(skd_skid_valid_q)
);

bind fv_credit fv_credit_chk #(
  .MAX    (MAX),
  .COUNT_W(COUNT_W)
) u_fv_credit_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .cr_take  (cr_take),
  .cr_return(cr_return),
  .cr_avail (cr_avail),
  .cr_count (cr_count)
);

bind fv_arb_rr fv_arb_rr_chk #(
  .N(N)
) u_fv_arb_rr_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .arb_req (arb_req),
  .arb_gnt (arb_gnt),
  .arb_take(arb_take),
  .arb_lock(arb_lock)
);

bind fv_ram_sp fv_ram_sp_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_fv_ram_sp_chk (
  .clk     (clk),
  .ram_en  (ram_en),
  .ram_we  (ram_we),
  .ram_addr(ram_addr)
);

bind fv_ram_1r1w fv_ram_1r1w_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_fv_ram_1r1w_chk (
  .clk    (clk),
  .wr_en  (wr_en),
  .wr_addr(wr_addr),
  .rd_en  (rd_en),
  .rd_addr(rd_addr)
);
