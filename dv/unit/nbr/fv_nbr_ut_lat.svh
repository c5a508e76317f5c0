// fv_nbr_ut_lat: response latency of one query kind: the cycle of every query transfer, and at
// each response the cycles since its query. doc/nbr.rst (query service) makes a response valid
// from edge t + UT_QRY_LAT at the earliest for a query transferred at edge t, so it is first
// sampled at edge t + UT_QRY_LAT + 1; an earlier response is an error. The minimum and the
// maximum seen are kept for the report.
class fv_nbr_ut_lat;
  string        name;
  int           min_lat;
  int           max_lat;
  local longint q_cyc   [$];

  function new(string name);
    this.name = name;
    min_lat   = 1 << 30;
    max_lat   = 0;
  endfunction

  function void sent(longint cyc);
    q_cyc.push_back(cyc);
  endfunction

  function void got(longint cyc);
    int l;
    if (q_cyc.size() == 0) return;
    l = int'(cyc - q_cyc.pop_front());
    if (l < min_lat) min_lat = l;
    if (l > max_lat) max_lat = l;
    if (l < UT_QRY_LAT + 1) begin
      fv_ut_report::error(
        $sformatf(
        "%s response sampled %0d cycles after its query, before edge t + %0d", name, l, UT_QRY_LAT
        ));
    end
  endfunction

  function void clear();
    q_cyc.delete();
  endfunction

  function string report();
    return $sformatf("%s latency %0d to %0d cycles (query transfer to response sample)", name,
                     min_lat, max_lat);
  endfunction
endclass
