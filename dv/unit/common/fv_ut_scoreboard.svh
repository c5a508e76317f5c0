// fv_ut_scoreboard: in-order reference queue of a stream cell (FIFO, skid, crossing).
// The source pushes every accepted entry; the sink checks every delivered entry against the
// oldest expected one. A reset of the cell empties the queue.
class fv_ut_scoreboard #(int W = 32);
  string      name;
  bit [W-1:0] expected_q[$];
  int         pushed;
  int         checked;
  int         flushed;

  function new(string name);
    this.name = name;
  endfunction

  function void push(bit [W-1:0] data);
    expected_q.push_back(data);
    pushed++;
  endfunction

  function void check(bit [W-1:0] data);
    bit [W-1:0] exp;
    if (expected_q.size() == 0) begin
      fv_ut_report::error($sformatf("%s: entry %h delivered, none expected", name, data));
      return;
    end
    exp = expected_q.pop_front();
    checked++;
    if (data !== exp) begin
      fv_ut_report::error($sformatf("%s: entry %h delivered, %h expected", name, data, exp));
    end
  endfunction

  function void flush();
    flushed += expected_q.size();
    expected_q.delete();
  endfunction

  function int size();
    return expected_q.size();
  endfunction
endclass
