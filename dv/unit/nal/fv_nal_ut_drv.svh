// fv_nal_ut_drv: driver of the row-done stream vlc_nal_row (doc/interfaces.rst, CAVLC, row
// staging and the NAL packer) and of the slice-done ready. Records become eligible at their
// queue time; a record that waits for its frame's abort goes only after sch_abort is set.
// Valid and data stay until the transfer; random idle cycles between records; random
// back-pressure on nal_sch_sdn (send_pct: the chance that a free cycle offers a record).
class fv_nal_ut_drv;
  typedef struct {
    fv_nal_ut_row    row;
    longint unsigned t;
  } item_t;

  virtual fv_nal_if vif;
  item_t            q             [$];
  fv_nal_ut_row     cur;
  int               sent;
  int               sdn_ready_pct;
  int               send_pct;

  function new(virtual fv_nal_if vif);
    this.vif      = vif;
    cur           = null;
    sent          = 0;
    sdn_ready_pct = 70;
    send_pct      = 60;
  endfunction

  function void push(fv_nal_ut_row r, longint unsigned t);
    item_t it;
    it.row = r;
    it.t   = t;
    q.push_back(it);
  endfunction

  function void reset_ports();
    vif.row_valid = 1'b0;
    vif.row_data  = '0;
    vif.sdn_ready = 1'b0;
    cur           = null;
    sent          = 0;
    q.delete();
  endfunction

  function void step(longint unsigned now);
    int k;
    if (vif.row_fire_q && cur != null) begin
      cur.sent = 1'b1;
      cur      = null;
      sent++;
      vif.row_valid = 1'b0;
    end
    if (cur == null && $urandom_range(0, 99) < send_pct) begin
      k = -1;
      foreach (q[i]) if (k < 0 && q[i].t <= now && (!q[i].row.hold || q[i].row.frm.aborted)) k = i;
      if (k >= 0) begin
        cur = q[k].row;
        q.delete(k);
        vif.row_data  = cur.record();
        vif.row_valid = 1'b1;
      end
    end
    vif.sdn_ready = ($urandom_range(0, 99) < sdn_ready_pct);
  endfunction
endclass
