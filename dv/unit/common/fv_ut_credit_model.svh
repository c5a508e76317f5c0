// fv_ut_credit_model: reference model of a credit counter: credits left, taken and returned.
class fv_ut_credit_model;
  int max_credits;
  int left;

  function new(int max_credits);
    this.max_credits = max_credits;
    left = max_credits;
  endfunction

  function void reset();
    left = max_credits;
  endfunction

  function void update(bit take, bit ret);
    left = left - int'(take) + int'(ret);
    if ((left < 0) || (left > max_credits)) begin
      fv_ut_report::error($sformatf("credit model out of range: %0d", left));
    end
  endfunction
endclass
