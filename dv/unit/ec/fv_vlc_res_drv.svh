// fv_vlc_res_drv: drives the residual coder's element input (valid/ready) at the rising edge
// with random gaps, holds each element until its transfer, hands transferred elements to the
// scoreboard, and drops the element on offer at a reset. It also drives the output's ready
// with phases of full rate, random back-pressure and long stalls.
class fv_vlc_res_drv #(
  int TAG_W = 4
);
  virtual fv_vlc_res_if #(TAG_W) vif;
  fv_vlc_res_gen                 gen;
  fv_vlc_res_sb                  sb;
  int                            to_send;
  int                            sent;
  local fv_vlc_res_txn           cur;
  local int                      cycle;
  local bit                      last_raw;

  function new(virtual fv_vlc_res_if #(TAG_W) vif, fv_vlc_res_gen gen, fv_vlc_res_sb sb,
               int to_send);
    this.vif     = vif;
    this.gen     = gen;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  local task offer(fv_vlc_res_txn t);
    vif.in_valid <= 1'b1;
    vif.in_raw   <= t.raw;
    vif.in_code  <= t.raw ? t.code : 32'($urandom);
    vif.in_len   <= t.raw ? 6'(t.len) : 6'($urandom);
    vif.in_tag   <= t.raw ? TAG_W'(t.tag) : TAG_W'($urandom);
    vif.in_cdc   <= !t.raw && t.kind == fv_vlc_res_txn::K_CDC;
    vif.in_ac    <= !t.raw && t.kind == fv_vlc_res_txn::K_AC;
    vif.in_nc    <= (t.raw || t.nc < 0) ? 5'($urandom) : 5'(t.nc);
    for (int i = 0; i < 16; i++) begin
      // Entries beyond the block's coefficient count carry garbage: the coder ignores them
      vif.in_lvl[16*i+:16] <= (!t.raw && i < t.max_num()) ? 16'(t.lvl[i]) : 16'($urandom);
    end
  endtask

  task run();
    int mode = 0;
    vif.in_valid  <= 1'b0;
    vif.out_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (cycle % 300 == 0) mode = $urandom_range(0, 2);
      vif.out_ready <= mode == 0 ? 1'b1 : mode == 1 ? 1'($urandom_range(
        0, 1
      )) : 1'($urandom_range(
        0, 9
      ) == 0);
      if (!vif.rst_n) begin
        vif.in_valid <= 1'b0;
        cur = null;
      end else begin
        if (cur != null && vif.in_valid && vif.in_ready) begin
          sb.push(cur);
          sent++;
          last_raw = cur.raw;
          cur      = null;
        end
        if (cur == null) begin
          // The stream ends with a raw pair, which delimits the last block
          if ((sent >= to_send && last_raw) || $urandom_range(0, 99) < 20) begin
            vif.in_valid <= 1'b0;
            vif.in_lvl   <= {256{1'bx}};
          end else begin
            cur = gen.next();
            offer(cur);
          end
        end
      end
    end
  endtask
endclass
