// fv_ut_rr_model: reference model of the round-robin arbiter, written from its specification
// (first requester after the last one served, grant held until taken and while locked).
class fv_ut_rr_model;
  int n;
  int last_served;  // index of the requester served last
  bit held;         // a grant is held
  int owner;        // holder of the held grant

  function new(int n);
    this.n = n;
    reset();
  endfunction

  function void reset();
    last_served = n - 1;  // requester 0 first
    held        = 0;
    owner       = 0;
  endfunction

  // Expected grant index for the requests of this cycle, -1 for none.
  function int grant(bit [31:0] req);
    if (held) begin
      return req[owner] ? owner : -1;
    end
    for (int k = 1; k <= n; k++) begin
      int idx = (last_served + k) % n;
      if (req[idx]) begin
        return idx;
      end
    end
    return -1;
  endfunction

  // State update at the edge, given this cycle's grant, take and lock.
  function void update(int gnt, bit take, bit lock);
    if (gnt >= 0) begin
      if (take) begin
        last_served = gnt;
      end
      held  = !(take && !lock);
      owner = gnt;
    end else begin
      held = held && lock;
    end
  endfunction
endclass
