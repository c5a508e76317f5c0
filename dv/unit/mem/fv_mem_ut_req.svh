// fv_mem_ut_req: one client request of the memory port as the testbench's client sees it:
// the FV_MRQ fields, the write payload (bytes in beat order, beat i lane j at i * beat bytes
// + j, with strobes), the read beats received with their responses, the write response, and
// the core cycles of presentation, handshake and completion. abort_at_accept records that
// sch_abort[TAG] was already set (TAGV = 1) at the request's handshake: mem had not issued it.
class fv_mem_ut_req;


  bit is_write;
  int unsigned port;  // index in the harness's read or write port table
  int unsigned cli;  // client number (AXI ID)
  longint unsigned addr;
  int unsigned len;  // beats - 1
  int unsigned ch;
  int unsigned tag;
  bit tagv;
  longint unsigned page_key;  // addr / 4 KB: the testbench's page lock
  bit [7:0] wdata[$];
  bit wstrb[$];
  bit [7:0] rdata[$];
  bit [1:0] rresp[$];
  bit [1:0] bresp;
  int unsigned w_sent;  // write beats transferred
  bit abort_at_accept;
  bit drain_at_accept;  // sch_drain was set at the handshake: mem must complete it locally
  bit others_blocked;  // reserved-credit case: another write port was waiting
  longint unsigned t_present;
  longint unsigned t_accept;
  longint unsigned t_done;
  bit alone_at_accept;  // read: no earlier burst of the client was pending at the handshake
  longint unsigned t_first_valid;  // read: core cycle of the first edge with its r_valid high

  function new();
    w_sent          = 0;
    abort_at_accept = 1'b0;
    drain_at_accept = 1'b0;
    others_blocked  = 1'b0;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  function longint unsigned end_addr();
    return addr + longint'(beats()) * UtBeatB;
  endfunction

  function bit [FV_MRQ_W-1:0] pack();
    bit [FV_MRQ_W-1:0] d = '0;
    d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = FV_MRQ_ADDR_W'(addr);
    d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]   = FV_MRQ_LEN_W'(len);
    d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]     = FV_MRQ_CH_W'(ch);
    d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]   = FV_MRQ_TAG_W'(tag);
    d[FV_MRQ_TAGV_LSB]                = tagv;
    d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]   = FV_MRQ_CLI_W'(cli);
    return d;
  endfunction

  function string to_string();
    return $sformatf(
      "%s %s addr 0x%0h beats %0d ch %0d tag %0d tagv %0d",
      UtCliName[cli],
      is_write ? "write" : "read",
      addr,
      beats(),
      ch,
      tag,
      tagv
    );
  endfunction

endclass
