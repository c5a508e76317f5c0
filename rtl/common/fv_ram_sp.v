// fv_ram_sp: single-port synchronous RAM wrapper (technology independent interface).
// Function: DEPTH words of WIDTH bits. At a rising edge with ram_en high, ram_we high writes
//   ram_wdata at ram_addr; ram_we low reads ram_addr.
// Latency: ram_rdata holds the word read one cycle after the read edge and keeps it through
//   cycles without ram_en. After a write cycle ram_rdata is undefined (the macros do not
//   define it); the simulation model returns X there, and for addresses at or above DEPTH.
// Technology: without `FV_ASAP7 the array is a behavioral register array (simulation, and
//   synthesis of small arrays). With `FV_ASAP7 (ASAP7 synthesis) an array of more than 4,096
//   bits is tiled from the fakeram7 macro of least total area: words across rows of macros
//   (chip enable per row, registered row select for the read multiplexer), bits across columns
//   (unused bits tied low); smaller arrays stay on flip-flops. FLOPS_ONLY = 1 keeps the array
//   on flip-flops under every technology (reference instance of the equivalence test only:
//   the ASAP7 flow refuses such arrays when they exceed 4,096 bits).
// Handshakes: none; the caller orders accesses. Reset: none (storage and read data).
module fv_ram_sp #(
  parameter integer WIDTH      = 32,   // word width in bits
  parameter integer DEPTH      = 256,  // words, 2 or more (need not be a power of two)
  parameter integer ADDR_W     = 8,    // address width, max(1, ceil(log2(DEPTH)))
  parameter integer FLOPS_ONLY = 0     // 1: flip-flop array under every technology
) (
  // Clock
  input  wire              clk,        // clock
  // Access port
  input  wire              ram_en,     // access at this edge
  input  wire              ram_we,     // 1: write, 0: read
  input  wire [ADDR_W-1:0] ram_addr,   // word address, below DEPTH
  input  wire [ WIDTH-1:0] ram_wdata,  // write data
  output wire [ WIDTH-1:0] ram_rdata   // read data, one cycle after the read
);

  // Elaboration-time parameter checks
  generate
    if ((WIDTH < 1) || (DEPTH < 2)) begin : g_bad_size
      $error("fv_ram_sp: WIDTH must be at least 1 and DEPTH at least 2");
    end
    if ((ADDR_W < 1) || (ADDR_W > 24) || ((1 << ADDR_W) < DEPTH) ||
        ((ADDR_W > 1) && ((1 << (ADDR_W - 1)) >= DEPTH))) begin : g_bad_addr_w
      $error("fv_ram_sp: ADDR_W must be max(1, clog2(DEPTH))");
    end
    if ((FLOPS_ONLY != 0) && (FLOPS_ONLY != 1)) begin : g_bad_flops_only
      $error("fv_ram_sp: FLOPS_ONLY must be 0 or 1");
    end
  endgenerate

  // One-port fakeram7 macros of the ASAP7 platform: words, bits, address bits, area (um2).
  localparam integer MACRO_COUNT = 9;
  function integer macro_words;
    input integer sel;
    begin
      case (sel)
        0:       macro_words = 64;
        1:       macro_words = 64;
        2:       macro_words = 64;
        3:       macro_words = 64;
        4:       macro_words = 128;
        5:       macro_words = 256;
        6:       macro_words = 256;
        7:       macro_words = 256;
        8:       macro_words = 2048;
        default: macro_words = 2048;
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer sel;
    begin
      case (sel)
        0:       macro_bits = 21;
        1:       macro_bits = 25;
        2:       macro_bits = 28;
        3:       macro_bits = 256;
        4:       macro_bits = 64;
        5:       macro_bits = 32;
        6:       macro_bits = 34;
        7:       macro_bits = 256;
        8:       macro_bits = 39;
        default: macro_bits = 39;
      endcase
    end
  endfunction

  function integer macro_abits;
    input integer sel;
    begin
      case (sel)
        0:       macro_abits = 6;
        1:       macro_abits = 6;
        2:       macro_abits = 6;
        3:       macro_abits = 6;
        4:       macro_abits = 7;
        5:       macro_abits = 8;
        6:       macro_abits = 8;
        7:       macro_abits = 8;
        8:       macro_abits = 11;
        default: macro_abits = 11;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer sel;
    begin
      case (sel)
        0:       macro_area = 56;
        1:       macro_area = 67;
        2:       macro_area = 75;
        3:       macro_area = 1517;
        4:       macro_area = 344;
        5:       macro_area = 344;
        6:       macro_area = 365;
        7:       macro_area = 2752;
        8:       macro_area = 3354;
        default: macro_area = 3354;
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

      wire [          MA-1:0] tile_addr;  // word address inside a macro
      wire [       ROW_W-1:0] tile_row;  // macro row addressed
      wire [        ROWS-1:0] tile_ce;  // chip enable per macro row
      wire [     COLS*MW-1:0] tile_wdata;  // write data padded to whole macros
      wire [ROWS*COLS*MW-1:0] tile_rdata;  // read data of every macro
      wire [     COLS*MW-1:0] row_rdata                                            [0:ROWS-1];
      reg  [       ROW_W-1:0] rd_row_q;  // row of the last read, selects ram_rdata

      if (ADDR_W > MA) begin : g_split_addr
        assign tile_addr = ram_addr[MA-1:0];
        assign tile_row  = ram_addr[ADDR_W-1:MA];
      end else if (ADDR_W == MA) begin : g_same_addr
        assign tile_addr = ram_addr;
        assign tile_row  = 1'b0;
      end else begin : g_short_addr
        assign tile_addr = {{(MA - ADDR_W) {1'b0}}, ram_addr};
        assign tile_row  = 1'b0;
      end

      if (PAD_W > 0) begin : g_pad
        assign tile_wdata = {{PAD_W{1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign tile_wdata = ram_wdata;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row_sel
        assign tile_ce[r]   = ram_en && (tile_row == r);
        assign row_rdata[r] = tile_rdata[r*COLS*MW +: COLS*MW];
      end

      // The read multiplexer follows the row of the last read; writes leave it.
      always @(posedge clk) begin
        if (ram_en && !ram_we) begin
          rd_row_q <= tile_row;
        end
      end

      assign ram_rdata = row_rdata[rd_row_q][WIDTH-1:0];

      case (SEL)
        0: begin : g_m64x21
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        1: begin : g_m64x25
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        2: begin : g_m64x28
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        3: begin : g_m64x256
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        4: begin : g_m128x64
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        5: begin : g_m256x32
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        6: begin : g_m256x34
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        7: begin : g_m256x256
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        8: begin : g_m2048x39
          for (r = 0; r < ROWS; r = r + 1) begin : g_row
            for (c = 0; c < COLS; c = c + 1) begin : g_col
              fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*MW +: MW]),
                .rd_out (tile_rdata[(r*COLS+c)*MW +: MW])
              );
            end
          end
        end
        default:
        begin : g_none
          $error("fv_ram_sp: no macro selected");
        end
      endcase
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q                          [0:DEPTH-1];  // storage
      reg [WIDTH-1:0] rdata_q;  // read data register

      always @(posedge clk) begin
        if (ram_en && ram_we) begin
          mem_q[ram_addr] <= ram_wdata;
        end
      end

      // Read data is undefined after a write (as on the macros): X in simulation.
      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            rdata_q <= {WIDTH{1'bx}};
          end else begin
            rdata_q <= mem_q[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

endmodule
