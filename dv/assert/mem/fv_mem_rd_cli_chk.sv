// fv_mem_rd_cli_chk: bound checker of fv_mem_rd_cli (read side of one client).
// A request is offered to the arbiter only when it is not of an aborted frame and the return
// buffer holds its whole burst; a granted request was offered; local completions and grants
// exclude each other; the info queue never holds more bursts than the order queue (so its
// room need not be checked); read data arrives only for a burst in the info queue; the client
// stream holds its beat until taken; a local burst's beats carry FV_MRSP_DROP and zero data.
module fv_mem_rd_cli_chk #(
  parameter int DATA_W = 128,
  parameter int FREE_W = 6,
  parameter int BEAT_W = 6,
  parameter int OQ_LW  = 5
) (
  input logic              clk,
  input logic              rst_n,
  input logic              arb_req,
  input logic              arb_gnt,
  input logic              hd_drop,
  input logic              hd_room,
  input logic              drop_take,
  input logic              iq_in_ready,
  input logic              iq_valid,
  input logic [ OQ_LW-1:0] iq_level,
  input logic [ OQ_LW-1:0] oq_level,
  input logic              rin_valid,
  input logic              oq_drop,
  input logic              oq_valid,
  input logic              cli_r_valid,
  input logic              cli_r_ready,
  input logic [DATA_W-1:0] cli_r_data,
  input logic              cli_r_last,
  input logic [       1:0] cli_r_resp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({arb_req, arb_gnt, drop_take, rin_valid, cli_r_valid}));
  a_req_rules :
  assert property (arb_req |-> !hd_drop && hd_room);
  a_gnt_req :
  assert property (arb_gnt |-> arb_req);
  a_gnt_drop_excl :
  assert property (!(arb_gnt && drop_take));
  a_iq_le_oq :
  assert property (int'(iq_level) <= int'(oq_level));
  a_iq_room :
  assert property (arb_gnt |-> iq_in_ready);
  a_rin_expected :
  assert property (rin_valid |-> iq_valid);
  a_r_hold :
  assert property (cli_r_valid && !cli_r_ready |=> cli_r_valid && $stable(
    {cli_r_data, cli_r_last, cli_r_resp}
  ));
  a_r_drop :
  assert property (cli_r_valid && oq_valid && oq_drop |-> cli_r_resp == 2'd1 && cli_r_data == '0);
  a_r_no_drop_code :
  assert property (cli_r_valid && !oq_drop |-> cli_r_resp != 2'd1);

endmodule
