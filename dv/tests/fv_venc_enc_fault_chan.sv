// fv_venc_enc_fault_chan: a channel of the top-level encoding tests whose frames go to hardware
// one at a time (lockstep) so that a fault can be planned per frame:
//  - a bus error (add_bus_error): before the frame's doorbell the memory model's only error
//    window is set over one of the frame's buffers, for reads or writes; at the frame's end its
//    status must be BUS_ERROR with the planned client (AXI ID), response and direction, and
//    ERR_HI:ERR_ADDR the start address of a burst of that client answered with that error
//    inside the window (doc/formats.rst, status area); CH_ERR_ADDR_HI/LO and CH_ERR_INFO must
//    hold the same burst with VALID set (doc/registers.rst, error capture), which the channel
//    then clears;
//  - an abort (add_abort): CH_ABORT is written at the frame's first SLICE_DONE; at ABORT_DONE
//    CH_ABORT.ABORT reads 0, CH_CTRL.EN 0 and CH_STATUS.NEED_IDR 1, and the next frame goes out
//    after CH_CTRL.EN is set again (doc/registers.rst, abort sequence). The core cycles from the
//    CH_ABORT write to the ABORT_DONE service are recorded.
// The frames' FSTAT codes and ring bytes are the scoreboard's (add_frame's outcome).
class fv_venc_enc_fault_chan #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_chan #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;

  // Bus error per frame: client, response, direction, window
  int           f_client[int];
  bit     [1:0] f_resp[int];
  bit           f_write[int];
  addr_t        f_lo[int];
  addr_t        f_hi[int];
  // Aborts per frame
  bit           f_abort[int];
  bit           abort_sent[int];
  longint       abort_cycle;
  // Core cycles of each fault (frame end seen or CH_ABORT written), for the race check
  longint       fault_cycle       [$];
  longint       drain_cycles      [$];  // CH_ABORT write to the ABORT_DONE service
  int           n_bus_err_checked;

  function new(env_t env_h, fv_env_pkg::fv_env_scoreboard sb_h, fv_env_pkg::fv_env_producer prod_h,
               fv_env_pkg::fv_env_cov cov_h, int channel, bit real_time);
    super.new(env_h, sb_h, prod_h, cov_h, channel, real_time);
    lockstep          = 1'b1;
    vary_idr_id       = 1'b1;
    n_bus_err_checked = 0;
    abort_cycle       = 0;
  endfunction

  // Frame k (planned with outcome BUS_ERROR) gets an error response resp on every burst of
  // direction write that touches [lo, hi].
  function void add_bus_error(int k, int client, bit [1:0] resp, bit write, addr_t lo, addr_t hi);
    f_client[k] = client;
    f_resp[k]   = resp;
    f_write[k]  = write;
    f_lo[k]     = lo;
    f_hi[k]     = hi;
  endfunction

  function void add_abort(int k);
    f_abort[k] = 1'b1;
  endfunction

  task automatic before_submit(int k);
    env.mem.cfg.err_windows.delete();
    if (f_client.exists(k))
      env.mem.cfg.add_err_window(f_lo[k], f_hi[k], f_resp[k], !f_write[k], f_write[k]);
    env.mem.monitor.rd_done.delete();
    env.mem.monitor.wr_done.delete();
  endtask

  // A burst the monitor saw: client id, start address a, direction, answered with resp.
  function bit burst_seen(int id, addr_t a, bit write, bit [1:0] resp);
    if (write) begin
      foreach (env.mem.monitor.wr_done[i]) begin
        fv_axi_pkg::fv_axi_txn t = env.mem.monitor.wr_done[i];
        if (t.id == unsigned'(id) && t.addr == a && t.worst_resp() == resp) return 1'b1;
      end
    end else begin
      foreach (env.mem.monitor.rd_done[i]) begin
        fv_axi_pkg::fv_axi_txn t = env.mem.monitor.rd_done[i];
        if (t.id == unsigned'(id) && t.addr == a && t.worst_resp() == resp) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic frame_done(int k, bit [31:0] stat0, addr_t da);
    bit    [31:0] lo;
    bit    [31:0] hi;
    bit    [31:0] info;
    addr_t        ea;
    if (!f_client.exists(k)) return;
    fault_cycle.push_back(env.vif.core_cycle);
    lo = word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_ERR_LO_OFS));
    ea = {24'd0, stat0[fv_env_pkg::FV_DSC_ERR_HI_LSB+:8], lo};
    if (int'(stat0[fv_env_pkg::FV_DSC_CLIENT_LSB+:fv_env_pkg::FV_DSC_CLIENT_W]) != f_client[k] ||
        stat0[fv_env_pkg::FV_DSC_RESP_LSB+:2] != f_resp[k] ||
        stat0[fv_env_pkg::FV_DSC_WRITE_BIT] != f_write[k])
      env.fail($sformatf(
               "%s frame %0d: STAT0 0x%08h, expected BUS_ERROR client %0d, RESP %0d, WRITE %0d",
               tag(),
               k,
               stat0,
               f_client[k],
               f_resp[k],
               f_write[k]
               ));
    if (!burst_seen(f_client[k], ea, f_write[k], f_resp[k]) || ea > f_hi[k])
      env.fail($sformatf(
               "%s frame %0d: error address 0x%010h is no burst of client %0d %s %0d in %s",
               tag(),
               k,
               ea,
               f_client[k],
               "answered with",
               f_resp[k],
               f_lo[k],
               $sformatf(
                 "0x%010h", f_hi[k]
               )
               ));
    env.rd_ok(ca("CH_ERR_ADDR_LO"), lo);
    env.rd_ok(ca("CH_ERR_ADDR_HI"), hi);
    env.rd_ok(ca("CH_ERR_INFO"), info);
    if ({hi[7:0], lo} != ea[39:0] || hi[31:8] != 0 || !info[env.rm.lsb(
        "CH_ERR_INFO.VALID"
      )] || int'(info[env.rm.lsb(
        "CH_ERR_INFO.CLIENT"
      )+:4]) != f_client[k] || info[env.rm.lsb(
        "CH_ERR_INFO.RESP"
      )+:2] != f_resp[k] || info[env.rm.lsb(
        "CH_ERR_INFO.WRITE"
      )] != f_write[k])
      env.fail($sformatf(
               "%s frame %0d: CH_ERR_ADDR 0x%02h_%08h, CH_ERR_INFO 0x%08h; status area %s",
               tag(),
               k,
               hi,
               lo,
               info,
               $sformatf(
                 "0x%010h, STAT0 0x%08h", ea, stat0
               )
               ));
    env.wr_ok(ca("CH_ERR_INFO"), env.rm.bit_of("CH_ERR_INFO.VALID"), "clear the error capture");
    env.rd_ok(ca("CH_ERR_INFO"), info);
    if (info[env.rm.lsb("CH_ERR_INFO.VALID")])
      env.fail($sformatf("%s: CH_ERR_INFO 0x%08h after VALID was cleared", tag(), info));
    env.note($sformatf(
             "%s frame %0d: BUS_ERROR client %0d RESP %0d WRITE %0d at 0x%010h as planned",
             tag(),
             k,
             f_client[k],
             f_resp[k],
             f_write[k],
             ea
             ));
    n_bus_err_checked++;
  endtask

  // The frame in flight (lockstep: frame n_done) is aborted at its first publication.
  task automatic published();
    if (!f_abort.exists(n_done) || abort_sent.exists(n_done) || n_sub != n_done + 1) return;
    abort_sent[n_done] = 1'b1;
    abort_cycle        = env.vif.core_cycle;
    fault_cycle.push_back(abort_cycle);
    env.wr_ok(ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort the frame being coded");
    abort_wait  = 1'b1;
    enable_next = 1'b1;
  endtask

  task automatic abort_done();
    bit [31:0] v;
    drain_cycles.push_back(env.vif.core_cycle - abort_cycle);
    env.note($sformatf(
             "%s: ABORT_DONE serviced %0d core cycles after the CH_ABORT write",
             tag(),
             env.vif.core_cycle - abort_cycle
             ));
    env.check(ca("CH_ABORT"), 32'h0, env.rm.bit_of("CH_ABORT.ABORT"),
              "CH_ABORT.ABORT after ABORT_DONE");
    env.check(ca("CH_CTRL"), 32'h0, 32'h1, "CH_CTRL.EN after ABORT_DONE");
    env.rd_ok(ca("CH_STATUS"), v);
    if (!v[env.rm.lsb("CH_STATUS.NEED_IDR")] || v[env.rm.lsb("CH_STATUS.BUSY")])
      env.fail($sformatf(
               "%s: CH_STATUS 0x%08h after ABORT_DONE (expected NEED_IDR, not BUSY)", tag(), v));
  endtask

endclass
