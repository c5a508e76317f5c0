// fv_ram_1r1w: synchronous RAM wrapper with one read port and one write port, one clock.
// Function: DEPTH words of WIDTH bits. At a rising edge, wr_en writes wr_data at wr_addr and
//   rd_en reads rd_addr; both may happen at the same edge at different addresses.
// Read during write: a read of the address written at the same edge is undefined (the macros
//   do not define it); the model returns X and the bound checker asserts it never happens.
// Latency: rd_data holds the word read one cycle after the read edge and keeps it through
//   cycles without rd_en.
// Technology: without `FV_ASAP7 the array is a behavioral register array (simulation, and
//   synthesis of small arrays). With `FV_ASAP7 (ASAP7 synthesis) an array of more than 4,096
//   bits is tiled from the fakeregfile macro of least total area: words across rows (write and
//   read enables per row, registered row select for the read multiplexer), bits across
//   columns (write mask all ones, unused bits tied low); smaller arrays stay on flip-flops.
//   FLOPS_ONLY = 1 keeps flip-flops under every technology (equivalence test reference only).
// Handshakes: none; the caller orders accesses. Reset: none (storage and read data).
module fv_ram_1r1w #(
  parameter integer WIDTH      = 32,   // word width in bits
  parameter integer DEPTH      = 256,  // words, 2 or more (need not be a power of two)
  parameter integer ADDR_W     = 8,    // address width, max(1, ceil(log2(DEPTH)))
  parameter integer FLOPS_ONLY = 0     // 1: flip-flop array under every technology
) (
  // Clock
  input  wire              clk,      // clock
  // Write port
  input  wire              wr_en,    // write at this edge
  input  wire [ADDR_W-1:0] wr_addr,  // write address, below DEPTH
  input  wire [ WIDTH-1:0] wr_data,  // write data
  // Read port
  input  wire              rd_en,    // read at this edge
  input  wire [ADDR_W-1:0] rd_addr,  // read address, below DEPTH
  output wire [ WIDTH-1:0] rd_data   // read data, one cycle after the read
);

  // Elaboration-time parameter checks
  generate
    if ((WIDTH < 1) || (DEPTH < 2)) begin : g_bad_size
      $error("fv_ram_1r1w: WIDTH must be at least 1 and DEPTH at least 2");
    end
    if ((ADDR_W < 1) || (ADDR_W > 24) || ((1 << ADDR_W) < DEPTH) ||
        ((ADDR_W > 1) && ((1 << (ADDR_W - 1)) >= DEPTH))) begin : g_bad_addr_w
      $error("fv_ram_1r1w: ADDR_W must be max(1, clog2(DEPTH))");
    end
    if ((FLOPS_ONLY != 0) && (FLOPS_ONLY != 1)) begin : g_bad_flops_only
      $error("fv_ram_1r1w: FLOPS_ONLY must be 0 or 1");
    end
  endgenerate

  // 1R1W fakeregfile macros of the ASAP7 platform: words, bits, address bits, area (um2).
  localparam integer MACRO_COUNT = 3;
  function integer macro_words;
    input integer sel;
    begin
      case (sel)
        0:       macro_words = 32;
        1:       macro_words = 64;
        2:       macro_words = 128;
        default: macro_words = 128;
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer sel;
    begin
      case (sel)
        0:       macro_bits = 46;
        1:       macro_bits = 64;
        2:       macro_bits = 64;
        default: macro_bits = 64;
      endcase
    end
  endfunction

  function integer macro_abits;
    input integer sel;
    begin
      case (sel)
        0:       macro_abits = 5;
        1:       macro_abits = 6;
        2:       macro_abits = 7;
        default: macro_abits = 7;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer sel;
    begin
      case (sel)
        0:       macro_area = 82;
        1:       macro_area = 229;
        2:       macro_area = 275;
        default: macro_area = 275;
      endcase
    end
  endfunction

  // Ceiling of a / b for positive constants (elaboration only).
  function integer ceil_div;
    input integer a;
    input integer b;
    begin
      ceil_div = (a + b - 1) / b;
    end
  endfunction

  // Macro with the least total area for the array (ties: the first in the table).
  function integer pick_macro;
    input integer words;
    input integer bits;
    integer sel;
    integer cost;
    integer best_cost;
    begin
      pick_macro = 0;
      best_cost  = 0;
      for (sel = 0; sel < MACRO_COUNT; sel = sel + 1) begin
        cost = ceil_div(words, macro_words(sel)) * ceil_div(bits, macro_bits(sel)) *
          macro_area(sel);
        if ((sel == 0) || (cost < best_cost)) begin
          pick_macro = sel;
          best_cost  = cost;
        end
      end
    end
  endfunction

`ifdef FV_ASAP7
  localparam integer USE_MACRO = ((FLOPS_ONLY == 0) && (WIDTH * DEPTH > 4096)) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      // Tiling: ROWS x COLS macros of MD words by MW bits, MA address bits each.
      localparam integer SEL = pick_macro(DEPTH, WIDTH);
      localparam integer MD = macro_words(SEL);
      localparam integer MW = macro_bits(SEL);
      localparam integer MA = macro_abits(SEL);
      localparam integer ROWS = ceil_div(DEPTH, MD);
      localparam integer COLS = ceil_div(WIDTH, MW);
      localparam integer ROW_W = (ADDR_W > MA) ? (ADDR_W - MA) : 1;
      localparam integer PAD_W = COLS * MW - WIDTH;
      genvar r;
      genvar c;

      wire [          MA-1:0] tile_waddr;  // write address inside a macro
      wire [          MA-1:0] tile_raddr;  // read address inside a macro
      wire [       ROW_W-1:0] tile_wrow;  // macro row written
      wire [       ROW_W-1:0] tile_rrow;  // macro row read
      wire [        ROWS-1:0] tile_wr_ce;  // write enable per macro row
      wire [        ROWS-1:0] tile_rd_ce;  // read enable per macro row
      wire [     COLS*MW-1:0] tile_wdata;  // write data padded to whole macros
      wire [ROWS*COLS*MW-1:0] tile_rdata;  // read data of every macro
      wire [     COLS*MW-1:0] row_rdata                                          [0:ROWS-1];
      reg  [       ROW_W-1:0] rd_row_q;  // row of the last read, selects rd_data

      if (ADDR_W > MA) begin : g_split_addr
        assign tile_waddr = wr_addr[MA-1:0];
        assign tile_raddr = rd_addr[MA-1:0];
        assign tile_wrow  = wr_addr[ADDR_W-1:MA];
        assign tile_rrow  = rd_addr[ADDR_W-1:MA];
      end else if (ADDR_W == MA) begin : g_same_addr
        assign tile_waddr = wr_addr;
        assign tile_raddr = rd_addr;
        assign tile_wrow  = 1'b0;
        assign tile_rrow  = 1'b0;
      end else begin : g_short_addr
        assign tile_waddr = {{(MA - ADDR_W) {1'b0}}, wr_addr};
        assign tile_raddr = {{(MA - ADDR_W) {1'b0}}, rd_addr};
        assign tile_wrow  = 1'b0;
        assign tile_rrow  = 1'b0;
      end

      if (PAD_W > 0) begin : g_pad
        assign tile_wdata = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign tile_wdata = wr_data;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row_sel
        assign tile_wr_ce[r] = wr_en && (tile_wrow == r);
        assign tile_rd_ce[r] = rd_en && (tile_rrow == r);
        assign row_rdata[r]  = tile_rdata[r*COLS*MW +: COLS*MW];
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= tile_rrow;
        end
      end

      assign rd_data = row_rdata[rd_row_q][WIDTH-1:0];

      case (SEL)
        0: begin : g_m32x46
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_ce[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[(r*COLS+c)*MW +: MW]),
                .wclk     (clk),
                .wen_in   (tile_wr_ce[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*MW +: MW]),
                .wmask_in ({MW{1'b1}})
              );
            end
          end
        end
        1: begin : g_m64x64
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_ce[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[(r*COLS+c)*MW +: MW]),
                .wclk     (clk),
                .wen_in   (tile_wr_ce[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*MW +: MW]),
                .wmask_in ({MW{1'b1}})
              );
            end
          end
        end
        2: begin : g_m128x64
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_ce[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[(r*COLS+c)*MW +: MW]),
                .wclk     (clk),
                .wen_in   (tile_wr_ce[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*MW +: MW]),
                .wmask_in ({MW{1'b1}})
              );
            end
          end
        end
        default:
        begin : g_none
          $error("fv_ram_1r1w: no macro selected");
        end
      endcase
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q                            [0:DEPTH-1];  // storage
      reg [WIDTH-1:0] rd_data_q;  // read data register

      always @(posedge clk) begin
        if (wr_en) begin
          mem_q[wr_addr] <= wr_data;
        end
      end

      // A read of the word written at the same edge is undefined: X in simulation.
      always @(posedge clk) begin
        if (rd_en) begin
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_q <= {WIDTH{1'bx}};
          end else begin
            rd_data_q <= mem_q[rd_addr];
          end
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
