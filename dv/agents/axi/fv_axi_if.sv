// fv_axi_if: AXI4 signals between the block's master port and the testbench's memory model.
// DATA_W is 64 or 128; ADDR_W and ID_W follow the top level's parameters. The harness generates
// aclk and aresetn and connects the signals to the DUT by name. Classes drive the slave side with
// nonblocking assignments after a rising edge and sample every channel at the rising edge.
interface fv_axi_if #(
  parameter int DATA_W = 128,
  parameter int ADDR_W = 40,
  parameter int ID_W   = 4
) (
  input logic aclk,
  input logic aresetn
);
  // Write address channel
  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic                awvalid;
  logic                awready;
  // Write data channel
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  // Write response channel
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  // Read address channel
  logic [    ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic                arvalid;
  logic                arready;
  // Read data channel
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
endinterface
