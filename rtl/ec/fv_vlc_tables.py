#!/usr/bin/env python3
"""Writes the CAVLC constant-table modules of rtl/ec from the standard's tables.

ITU-T Rec. H.264, clause 9.2: Table 9-5 (coeff_token), Tables 9-7 and 9-8 (total_zeros of 4x4
blocks), Table 9-9 (a) (total_zeros of chroma DC 2x2 blocks), Table 9-10 (run_before); clause
9.1.2, Table 9-4 (coded_block_pattern mapping of me(v), ChromaArrayType 1).
The tables are typed below as the standard prints them (bit strings, first bit first).
Usage, from the repository root: python3 rtl/ec/fv_vlc_tables.py [folder], then format the
three outputs (rtl/ec/fv_vlc_ctok.v, fv_vlc_ztab.v, fv_vlc_cbpt.v, or those in the folder given)
with the project's Verible flags (make format).
"""
import os
import sys

# Table 9-5, one list per column (0<=nC<2, 2<=nC<4, 4<=nC<8, nC=-1); entry [TotalCoeff] is a
# list indexed by TrailingOnes. The column 8<=nC is the 6-bit fixed-length code of the standard.
CT = [
    [["1"],
     ["000101", "01"],
     ["00000111", "000100", "001"],
     ["000000111", "00000110", "0000101", "00011"],
     ["0000000111", "000000110", "00000101", "000011"],
     ["00000000111", "0000000110", "000000101", "0000100"],
     ["0000000001111", "00000000110", "0000000101", "00000100"],
     ["0000000001011", "0000000001110", "00000000101", "000000100"],
     ["0000000001000", "0000000001010", "0000000001101", "0000000100"],
     ["00000000001111", "00000000001110", "0000000001001", "00000000100"],
     ["00000000001011", "00000000001010", "00000000001101", "0000000001100"],
     ["000000000001111", "000000000001110", "00000000001001", "00000000001100"],
     ["000000000001011", "000000000001010", "000000000001101", "00000000001000"],
     ["0000000000001111", "000000000000001", "000000000001001", "000000000001100"],
     ["0000000000001011", "0000000000001110", "0000000000001101", "000000000001000"],
     ["0000000000000111", "0000000000001010", "0000000000001001", "0000000000001100"],
     ["0000000000000100", "0000000000000110", "0000000000000101", "0000000000001000"]],
    [["11"],
     ["001011", "10"],
     ["000111", "00111", "011"],
     ["0000111", "001010", "001001", "0101"],
     ["00000111", "000110", "000101", "0100"],
     ["00000100", "0000110", "0000101", "00110"],
     ["000000111", "00000110", "00000101", "001000"],
     ["00000001111", "000000110", "000000101", "000100"],
     ["00000001011", "00000001110", "00000001101", "0000100"],
     ["000000001111", "00000001010", "00000001001", "000000100"],
     ["000000001011", "000000001110", "000000001101", "00000001100"],
     ["000000001000", "000000001010", "000000001001", "00000001000"],
     ["0000000001111", "0000000001110", "0000000001101", "000000001100"],
     ["0000000001011", "0000000001010", "0000000001001", "0000000001100"],
     ["0000000000111", "00000000001011", "0000000000110", "0000000001000"],
     ["00000000001001", "00000000001000", "00000000001010", "0000000000001"],
     ["00000000000111", "00000000000110", "00000000000101", "00000000000100"]],
    [["1111"],
     ["001111", "1110"],
     ["001011", "01111", "1101"],
     ["001000", "01100", "01110", "1100"],
     ["0001111", "01010", "01011", "1011"],
     ["0001011", "01000", "01001", "1010"],
     ["0001001", "001110", "001101", "1001"],
     ["0001000", "001010", "001001", "1000"],
     ["00001111", "0001110", "0001101", "01101"],
     ["00001011", "00001110", "0001010", "001100"],
     ["000001111", "00001010", "00001101", "0001100"],
     ["000001011", "000001110", "00001001", "00001100"],
     ["000001000", "000001010", "000001101", "00001000"],
     ["0000001101", "000000111", "000001001", "000001100"],
     ["0000001001", "0000001100", "0000001011", "0000001010"],
     ["0000000101", "0000001000", "0000000111", "0000000110"],
     ["0000000001", "0000000100", "0000000011", "0000000010"]],
    [["01"],
     ["000111", "1"],
     ["000100", "000110", "001"],
     ["000011", "0000011", "0000010", "000101"],
     ["000010", "00000011", "00000010", "0000000"]],
]


def ct_fixed(tc, t1):
    """Column 8 <= nC: 6-bit fixed-length code; 000011 for TotalCoeff 0."""
    if tc == 0:
        return "000011"
    return format(((tc - 1) << 2) | t1, "06b")


# Tables 9-7 and 9-8: [TotalCoeff - 1][total_zeros]
TZ = [
    ["1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010", "0000011",
     "0000010", "00000011", "00000010", "000000011", "000000010", "000000001"],
    ["111", "110", "101", "100", "011", "0101", "0100", "0011", "0010", "00011", "00010",
     "000011", "000010", "000001", "000000"],
    ["0101", "111", "110", "101", "0100", "0011", "100", "011", "0010", "00011", "00010",
     "000001", "00001", "000000"],
    ["00011", "111", "0101", "0100", "110", "101", "100", "0011", "011", "0010", "00010",
     "00001", "00000"],
    ["0101", "0100", "0011", "111", "110", "101", "100", "011", "0010", "00001", "0001",
     "00000"],
    ["000001", "00001", "111", "110", "101", "100", "011", "010", "0001", "001", "000000"],
    ["000001", "00001", "101", "100", "011", "11", "010", "0001", "001", "000000"],
    ["000001", "0001", "00001", "011", "11", "10", "010", "001", "000000"],
    ["000001", "000000", "0001", "11", "10", "001", "01", "00001"],
    ["00001", "00000", "001", "11", "10", "01", "0001"],
    ["0000", "0001", "001", "010", "1", "011"],
    ["0000", "0001", "01", "1", "001"],
    ["000", "001", "1", "01"],
    ["00", "01", "1"],
    ["0", "1"],
]

# Table 9-9 (a): chroma DC 2x2, [TotalCoeff - 1][total_zeros]
TZC = [["1", "01", "001", "000"], ["1", "01", "00"], ["1", "0"]]

# Table 9-10: [min(zerosLeft, 7) - 1][run_before]
RB = [
    ["1", "0"],
    ["1", "01", "00"],
    ["11", "10", "01", "00"],
    ["11", "10", "01", "001", "000"],
    ["11", "10", "011", "010", "001", "000"],
    ["11", "000", "001", "011", "010", "101", "100"],
    ["111", "110", "101", "100", "011", "010", "001", "0001", "00001", "000001", "0000001",
     "00000001", "000000001", "0000000001", "00000000001"],
]

# Table 9-4: codeNum 0..47 -> coded_block_pattern, Intra_4x4 column and Inter column
CBP_INTRA = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46, 16, 3, 5, 10, 12, 19,
             21, 26, 28, 35, 37, 42, 44, 1, 2, 4, 8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34,
             36, 40, 38, 41]
CBP_INTER = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35, 37, 42, 44,
             33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22,
             25, 38, 41]

HDR = "// Generated by rtl/ec/fv_vlc_tables.py from the standard's tables; do not edit by hand.\n"


def item(sel, bits, cw, lw):
    return "      %s: begin code = %d'b%s; len = %d'd%d; end\n" % (
        sel, cw, bits.rjust(cw, "0"), lw, len(bits))


def ctok_item(sel, bits):
    return "      %s: begin code_c[%d] = 16'b%s; len_c[%d] = 5'd%d; end\n" % (
        sel[1], sel[0], bits.rjust(16, "0"), sel[0], len(bits))


def write_ctok(path):
    # One case table per column (128 entries each): a single table over column, TotalCoeff and
    # TrailingOnes would be one 1,024-entry constant table, which synthesis turns into a ROM
    # larger than the flow accepts for arrays held in flip-flops.
    rows = [[] for _ in range(5)]
    for col in range(5):
        for tc in range(17):
            for t1 in range(4):
                if col == 3:
                    if t1 > min(tc, 3):
                        continue
                    bits = ct_fixed(tc, t1)
                elif col == 4:
                    if tc > 4 or t1 >= len(CT[3][tc]):
                        continue
                    bits = CT[3][tc][t1]
                else:
                    if t1 >= len(CT[col][tc]):
                        continue
                    bits = CT[col][tc][t1]
                sel = "{5'd%d, 2'd%d}" % (tc, t1)
                rows[col].append(ctok_item((col, sel), bits))
    with open(path, "w") as f:
        f.write("// fv_vlc_ctok: coeff_token code table (ITU-T Rec. H.264, clause 9.2.1, Table"
                " 9-5).\n")
        f.write(HDR)
        f.write("// Function: combinational lookup of the coeff_token code (right aligned) and"
                " its length\n")
        f.write("//   for the column ctok_col (0: 0<=nC<2, 1: 2<=nC<4, 2: 4<=nC<8, 3: 8<=nC, 4:"
                " nC=-1),\n")
        f.write("//   TotalCoeff ctok_tc and TrailingOnes ctok_t1 (one table per column)."
                " Pairs the\n")
        f.write("//   standard does not define give length 0. Latency: none (constant table, no"
                " state).\n")
        f.write("// Handshakes: none.\n")
        f.write("module fv_vlc_ctok (\n")
        f.write("  // Lookup\n")
        f.write("  input  wire [2:0]  ctok_col,   // table column\n")
        f.write("  input  wire [4:0]  ctok_tc,    // TotalCoeff, 0..16\n")
        f.write("  input  wire [1:0]  ctok_t1,    // TrailingOnes, 0..3\n")
        f.write("  output reg  [15:0] ctok_code,  // code, right aligned\n")
        f.write("  output reg  [4:0]  ctok_len    // code length, 1..16 (0: undefined pair)\n")
        f.write(");\n\n")
        f.write("  reg [15:0] code_c[0:4];  // code of each column\n")
        f.write("  reg [4:0]  len_c[0:4];   // length of each column\n\n")
        for col in range(5):
            f.write("  always @(*) begin\n")
            f.write("    case ({ctok_tc, ctok_t1})\n")
            f.writelines(rows[col])
            f.write("      default: begin code_c[%d] = 16'd0; len_c[%d] = 5'd0; end\n"
                    % (col, col))
            f.write("    endcase\n")
            f.write("  end\n\n")
        f.write("  always @(*) begin\n")
        f.write("    if (ctok_col <= 3'd4) begin\n")
        f.write("      ctok_code = code_c[ctok_col];\n")
        f.write("      ctok_len  = len_c[ctok_col];\n")
        f.write("    end else begin\n")
        f.write("      ctok_code = 16'd0;\n")
        f.write("      ctok_len  = 5'd0;\n")
        f.write("    end\n")
        f.write("  end\n\nendmodule\n")


def write_ztab(path):
    tz_rows = []
    for tc in range(1, 16):
        for tz, bits in enumerate(TZ[tc - 1]):
            tz_rows.append(item("{1'b0, 4'd%d, 4'd%d}" % (tc, tz), bits, 9, 4))
    for tc in range(1, 4):
        for tz, bits in enumerate(TZC[tc - 1]):
            tz_rows.append(item("{1'b1, 4'd%d, 4'd%d}" % (tc, tz), bits, 9, 4))
    rb_rows = []
    for zl in range(1, 8):
        for run, bits in enumerate(RB[zl - 1]):
            rb_rows.append(item("{3'd%d, 4'd%d}" % (zl, run), bits, 11, 4))
    with open(path, "w") as f:
        f.write("// fv_vlc_ztab: total_zeros and run_before code tables (ITU-T Rec. H.264,"
                " clause 9.2.3:\n")
        f.write("//   Tables 9-7, 9-8, 9-9 (a) and 9-10).\n")
        f.write(HDR)
        f.write("// Function: two independent combinational lookups. total_zeros: 4x4 tables for\n")
        f.write("//   tz_cdc = 0 (TotalCoeff 1..15), the chroma DC 2x2 table for tz_cdc = 1"
                " (TotalCoeff\n")
        f.write("//   1..3). run_before: zerosLeft clipped to 7 (rb_zl 1..7), run_before 0..14."
                " Codes are\n")
        f.write("//   right aligned; undefined entries give length 0.\n")
        f.write("// Latency: none (constant tables, no state). Handshakes: none.\n")
        f.write("module fv_vlc_ztab (\n")
        f.write("  // total_zeros lookup\n")
        f.write("  input  wire        tz_cdc,   // 1: chroma DC block (maxNumCoeff 4)\n")
        f.write("  input  wire [3:0]  tz_tc,    // TotalCoeff, 1..15\n")
        f.write("  input  wire [3:0]  tz_tz,    // total_zeros\n")
        f.write("  output reg  [8:0]  tz_code,  // code, right aligned\n")
        f.write("  output reg  [3:0]  tz_len,   // code length, 1..9\n")
        f.write("  // run_before lookup\n")
        f.write("  input  wire [2:0]  rb_zl,    // Min(zerosLeft, 7), 1..7\n")
        f.write("  input  wire [3:0]  rb_run,   // run_before, 0..14\n")
        f.write("  output reg  [10:0] rb_code,  // code, right aligned\n")
        f.write("  output reg  [3:0]  rb_len    // code length, 1..11\n")
        f.write(");\n\n")
        f.write("  reg [8:0]  code;\n  reg [3:0]  len;\n  reg [10:0] rcode;\n  reg [3:0] "
                " rlen;\n\n")
        f.write("  always @(*) begin\n")
        f.write("    case ({tz_cdc, tz_tc, tz_tz})\n")
        f.writelines(tz_rows)
        f.write("      default: begin code = 9'd0; len = 4'd0; end\n")
        f.write("    endcase\n")
        f.write("    tz_code = code;\n    tz_len  = len;\n  end\n\n")
        f.write("  always @(*) begin\n")
        f.write("    case ({rb_zl, rb_run})\n")
        f.writelines(r.replace("code =", "rcode =").replace("len =", "rlen =") for r in rb_rows)
        f.write("      default: begin rcode = 11'd0; rlen = 4'd0; end\n")
        f.write("    endcase\n")
        f.write("    rb_code = rcode;\n    rb_len  = rlen;\n  end\n\nendmodule\n")


def write_cbpt(path):
    with open(path, "w") as f:
        f.write("// fv_vlc_cbpt: coded_block_pattern to me(v) codeNum (ITU-T Rec. H.264, clause"
                " 9.1.2,\n")
        f.write("//   Table 9-4, ChromaArrayType 1).\n")
        f.write(HDR)
        f.write("// Function: combinational inverse of Table 9-4: the codeNum of"
                " coded_block_pattern\n")
        f.write("//   cbpt_cbp in the Intra_4x4 column (cbpt_intra = 1) or the Inter column.\n")
        f.write("// Latency: none (constant table, no state). Handshakes: none.\n")
        f.write("module fv_vlc_cbpt (\n")
        f.write("  // Lookup\n")
        f.write("  input  wire       cbpt_intra,  // 1: Intra_4x4 column, 0: Inter column\n")
        f.write("  input  wire [5:0] cbpt_cbp,    // coded_block_pattern, 0..47\n")
        f.write("  output reg  [5:0] cbpt_code    // codeNum, 0..47\n")
        f.write(");\n\n")
        f.write("  always @(*) begin\n")
        f.write("    case ({cbpt_intra, cbpt_cbp})\n")
        for intra, col in ((1, CBP_INTRA), (0, CBP_INTER)):
            for code, cbp in enumerate(col):
                f.write("      {1'b%d, 6'd%d}: cbpt_code = 6'd%d;\n" % (intra, cbp, code))
        f.write("      default: cbpt_code = 6'd0;\n")
        f.write("    endcase\n")
        f.write("  end\n\nendmodule\n")


def self_check():
    # Prefix-free check of every variable-length table (a typing slip shows up here).
    def prefix_free(codes):
        for a in codes:
            for b in codes:
                if a is not b and b.startswith(a):
                    raise SystemExit("table not prefix free: %s %s" % (a, b))
    for col in range(4):
        prefix_free([c for row in CT[col] for c in row])
    for row in TZ + TZC + RB:
        prefix_free(row)
    for tc in range(1, 16):
        assert len(TZ[tc - 1]) == 17 - tc
    for zl in range(1, 7):
        assert len(RB[zl - 1]) == zl + 1
    assert sorted(CBP_INTRA) == list(range(48)) and sorted(CBP_INTER) == list(range(48))


if __name__ == "__main__":
    self_check()
    # Output folder: the first argument (the table check of dv/tests.list writes elsewhere and
    # compares), else this file's folder.
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    write_ctok(os.path.join(out, "fv_vlc_ctok.v"))
    write_ztab(os.path.join(out, "fv_vlc_ztab.v"))
    write_cbpt(os.path.join(out, "fv_vlc_cbpt.v"))
