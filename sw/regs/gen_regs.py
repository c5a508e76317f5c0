#!/usr/bin/env python3
"""Generate the register constant tables of Fulmar-VENC from sw/regs/fv_venc_regs.csv.

Writes sw/fv_venc_regs.h (C), rtl/include/fv_regs.vh (Verilog localparams) and
doc/registers_table.rst (register tables included by doc/registers.rst).
Run from anywhere:  python3 sw/regs/gen_regs.py         (write the files)
                    python3 sw/regs/gen_regs.py --check (exit 1 if a file is stale)
Configuration-dependent reset values come from rtl/include/fv_cfg_*.vh.
Python 3 standard library only.
"""
import csv
import os
import re
import sys
import textwrap

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
SRC = "sw/regs/fv_venc_regs.csv"
CMD = "python3 sw/regs/gen_regs.py"
CONFIGS = (("MULTICAM", "rtl/include/fv_cfg_multicam.vh"),
           ("SENSOR", "rtl/include/fv_cfg_sensor.vh"))
ACCESS = ("RO", "RW", "W1C", "W1S", "WO")
DOMAINS = ("apb", "shadow", "core")
RULES = ("", "lock", "full")


def fail(msg):
    sys.stderr.write("gen_regs: error: %s\n" % msg)
    sys.exit(1)


def num(text, where):
    try:
        return int(text, 0)
    except ValueError:
        fail("%s: not a number: %r" % (where, text))


def read_cfg(path):
    vals = {}
    pat = re.compile(r"^\s*localparam\s+integer\s+(CFG_\w+)\s*=\s*(\d+)\s*;")
    with open(os.path.join(ROOT, path)) as f:
        for line in f:
            m = pat.match(line)
            if m:
                vals[m.group(1)] = int(m.group(2))
    if not vals:
        fail("no CFG_ values in %s" % path)
    return vals


def cfg_value(expr, cfg, where):
    m = re.match(r"^cfg:(CFG_\w+)(?:/(\d+))?$", expr)
    if not m or m.group(1) not in cfg:
        fail("%s: bad configuration reset %r" % (where, expr))
    v = cfg[m.group(1)]
    if m.group(2):
        d = int(m.group(2))
        if v % d:
            fail("%s: %s not a multiple of %d" % (where, m.group(1), d))
        v //= d
    return v


def load():
    consts, enums, regs = [], [], []
    cfgs = [(name, read_cfg(path)) for name, path in CONFIGS]
    with open(os.path.join(ROOT, SRC), newline="") as f:
        rows = list(csv.DictReader(f))
    for n, r in enumerate(rows, start=2):
        where = "%s:%d" % (SRC, n)
        kind = r["kind"]
        if kind == "CONST":
            consts.append((r["name"], num(r["reset"], where), r["description"]))
        elif kind == "ENUM":
            enums.append((r["block"], r["name"], num(r["reset"], where), r["description"]))
        elif kind == "REG":
            if r["block"] not in ("global", "channel"):
                fail("%s: block must be global or channel" % where)
            if r["domain"] not in DOMAINS or r["rule"] not in RULES:
                fail("%s: bad domain or rule" % where)
            regs.append({"block": r["block"], "name": r["name"],
                         "ofs": num(r["offset"], where), "domain": r["domain"],
                         "rule": r["rule"], "desc": r["description"], "fields": []})
        elif kind == "FIELD":
            if not regs:
                fail("%s: field before any register" % where)
            msb, lsb = num(r["msb"], where), num(r["lsb"], where)
            if not 0 <= lsb <= msb <= 31:
                fail("%s: bad bit range" % where)
            if r["access"] not in ACCESS:
                fail("%s: bad access %r" % (where, r["access"]))
            fld = {"name": r["name"], "msb": msb, "lsb": lsb, "w": msb - lsb + 1,
                   "access": r["access"], "desc": r["description"], "range": None}
            if r["reset"].startswith("cfg:"):
                fld["cfg"] = r["reset"]
                fld["reset"] = {c: cfg_value(r["reset"], v, where) for c, v in cfgs}
                vals = fld["reset"].values()
            else:
                fld["reset"] = num(r["reset"], where)
                vals = [fld["reset"]]
            for v in vals:
                if not 0 <= v < (1 << fld["w"]):
                    fail("%s: reset does not fit the field" % where)
            if r["range"]:
                lo, hi = r["range"].split("..")
                fld["range"] = (num(lo, where), num(hi, where))
            regs[-1]["fields"].append(fld)
        else:
            fail("%s: unknown kind %r" % (where, kind))
    return consts, enums, regs


def check(consts, regs):
    c = {k: v for k, v, _ in consts}
    for blk in ("global", "channel"):
        seen = {}
        for r in (x for x in regs if x["block"] == blk):
            limit = c["CH_BASE"] if blk == "global" else c["CH_STRIDE"]
            if r["ofs"] % 4 or r["ofs"] >= limit:
                fail("%s: offset 0x%x misaligned or outside its block" % (r["name"], r["ofs"]))
            if r["ofs"] in seen:
                fail("%s and %s share offset 0x%x" % (r["name"], seen[r["ofs"]], r["ofs"]))
            seen[r["ofs"]] = r["name"]
            if not r["fields"]:
                fail("%s has no field" % r["name"])
            used = 0
            for f in r["fields"]:
                m = mask(f)
                if used & m:
                    fail("%s.%s overlaps another field" % (r["name"], f["name"]))
                used |= m
    if c["CH_BASE"] + 8 * c["CH_STRIDE"] > (1 << c["APB_ADDR_W"]):
        fail("channel blocks do not fit the APB window")


def mask(f):
    return ((1 << f["w"]) - 1) << f["lsb"]


def reg_mask(r, accesses):
    m = 0
    for f in r["fields"]:
        if f["access"] in accesses:
            m |= mask(f)
    return m


def reg_reset(r, cfg=None):
    v = 0
    for f in r["fields"]:
        rv = f["reset"][cfg] if isinstance(f["reset"], dict) else f["reset"]
        v |= rv << f["lsb"]
    return v


def has_cfg(r):
    return any(isinstance(f["reset"], dict) for f in r["fields"])


def banner(cmt):
    return ["%s Generated file: do not edit." % cmt,
            "%s Generated from %s by the command: %s" % (cmt, SRC, CMD),
            "%s Edit the register description and run the command again." % cmt]


def gen_c(consts, enums, regs):
    b = banner(" *")
    o = ["/" + b[0][1:]] + b[1:] + [" */"]
    o += ["#ifndef FV_VENC_REGS_H", "#define FV_VENC_REGS_H", "", "#include <stdint.h>", ""]
    for k, v, d in consts:
        o += ccomment(d)
        o.append("#define FV_%-34s %s" % (k, ("0x%Xu" if v > 255 else "%du") % v))
    o.append("#define FV_CH_OFS(ch, ofs) (FV_CH_BASE + (uint32_t)(ch) * FV_CH_STRIDE + (ofs))")
    o.append("")
    o.append("")
    o.append("/* Encodings */")
    for g, k, v, d in enums:
        o += ccomment(d)
        o.append("#define FV_%-34s %du" % (g + "_" + k, v))
    for r in regs:
        o.append("")
        rel = " Offset inside a channel block." if r["block"] == "channel" else ""
        o += ccomment("%s: %s.%s" % (r["name"], r["desc"], rel))
        p = "FV_" + r["name"]
        o.append("#define %-37s 0x%03Xu" % (p + "_OFS", r["ofs"]))
        if has_cfg(r):
            for c, _ in CONFIGS:
                o.append("#define %-37s 0x%08Xu" % (p + "_RESET_" + c, reg_reset(r, c)))
        else:
            o.append("#define %-37s 0x%08Xu" % (p + "_RESET", reg_reset(r)))
        o.append("#define %-37s 0x%08Xu" % (p + "_WMASK", reg_mask(r, ("RW", "W1C", "W1S", "WO"))))
        for f in r["fields"]:
            q = p + "_" + f["name"]
            o.append("#define %-37s %du" % (q + "_SHIFT", f["lsb"]))
            o.append("#define %-37s %du" % (q + "_WIDTH", f["w"]))
            o.append("#define %-37s 0x%08Xu" % (q + "_MASK", mask(f)))
            if f["range"]:
                o.append("#define %-37s (%d)" % (q + "_MIN", f["range"][0]))
                o.append("#define %-37s (%d)" % (q + "_MAX", f["range"][1]))
    o += ["", "#endif /* FV_VENC_REGS_H */", ""]
    return "\n".join(o)


def ccomment(text):
    lines = textwrap.wrap(text, 92)
    if len(lines) == 1:
        return ["/* %s */" % lines[0]]
    return ["/* " + lines[0]] + [" * " + x for x in lines[1:]] + [" */"]


def vhex(width, v):
    return "%d'h%X" % (width, v)


def gen_v(consts, enums, regs):
    c = {k: v for k, v, _ in consts}
    aw = c["APB_ADDR_W"]
    o = banner("//")
    o.append("// Register offsets (global: absolute; CH_*: inside a channel block at")
    o.append("// FV_CH_BASE + channel * FV_CH_STRIDE), field LSBs and widths, reset values and")
    o.append("// access masks. DOM: 0 APB domain, 1 APB shadow copied to the core on write,")
    o.append("// 2 core domain. LOCK: write refused while the channel is enabled or busy.")
    o.append("// FULL: a write needs PSTRB all ones.")
    o.append("// Every including module uses only part of the file: unused-localparam warnings are")
    o.append("// waived for the file's extent (lint_on restores them for the including module).")
    o.append("/* verilator lint_off UNUSEDPARAM */")
    for k, v, d in consts:
        o += ["// " + x for x in textwrap.wrap(d, 96)]
        if v > 0xFFFF:
            o.append("localparam [31:0] FV_%s = %s;" % (k, vhex(32, v)))
        else:
            o.append("localparam integer FV_%s = %d;" % (k, v))
    o.append("localparam integer FV_DOM_APB = 0;")
    o.append("localparam integer FV_DOM_SHADOW = 1;")
    o.append("localparam integer FV_DOM_CORE = 2;")
    for g, k, v, d in enums:
        o.append("localparam integer FV_%s_%s = %d;" % (g, k, v))
    for r in regs:
        p = "FV_" + r["name"]
        o.append("// %s" % r["name"])
        o.append("localparam [%d:0] %s_OFS = %s;" % (aw - 1, p, vhex(aw, r["ofs"])))
        o.append("localparam integer %s_DOM = %d;" % (p, DOMAINS.index(r["domain"])))
        o.append("localparam integer %s_LOCK = %d;" % (p, int(r["rule"] == "lock")))
        o.append("localparam integer %s_FULL = %d;" % (p, int(r["rule"] == "full")))
        if has_cfg(r):
            o.append("// %s_RST: fields come from the configuration parameters" % p)
        else:
            o.append("localparam [31:0] %s_RST = %s;" % (p, vhex(32, reg_reset(r))))
        for a in ACCESS:
            o.append("localparam [31:0] %s_%sMASK = %s;" % (p, a, vhex(32, reg_mask(r, (a,)))))
        for f in r["fields"]:
            q = p + "_" + f["name"]
            o.append("localparam integer %s_LSB = %d;" % (q, f["lsb"]))
            o.append("localparam integer %s_W = %d;" % (q, f["w"]))
            if f["range"]:
                o.append("localparam integer %s_MIN = %d;" % (q, f["range"][0]))
                o.append("localparam integer %s_MAX = %d;" % (q, f["range"][1]))
    o.append("/* verilator lint_on UNUSEDPARAM */")
    o.append("")
    return "\n".join(o)


def rst_table(header, rows, widths):
    o = [".. list-table::", "   :header-rows: 1", "   :widths: " + " ".join(map(str, widths)), ""]
    for row in [header] + rows:
        for i, cell in enumerate(row):
            lines = textwrap.wrap(cell or " ", 100 - 7) or [" "]
            o.append(("   * - " if i == 0 else "     - ") + lines[0])
            o += ["       " + x for x in lines[1:]]
    return o + [""]


def gen_rst(consts, enums, regs):
    c = {k: v for k, v, _ in consts}
    o = [".."] + ["   " + x[4:] for x in banner("///")] + [""]
    o.append("Register summary")
    o.append("----------------")
    o.append("")
    text = ("Global registers are at the offsets given. Channel n's registers are at "
            "0x%X + n * 0x%X plus the offset given." % (c["CH_BASE"], c["CH_STRIDE"]))
    o += textwrap.wrap(text, 96)
    o.append("")
    o += textwrap.wrap(
        "Domain: apb (held in the APB domain, no wait state), shadow (held in the APB "
        "domain, copied to the core on write: reads without wait states, writes with), "
        "core (held in the core domain: reads and writes with wait states). Rule: lock "
        "(written only while the channel is disabled and idle), full (written only with "
        "PSTRB all ones).", 96)
    o.append("")
    rows = [["0x%03X" % r["ofs"], r["name"], r["block"], r["domain"], r["rule"], r["desc"]]
            for r in regs]
    o += rst_table(["Offset", "Register", "Block", "Domain", "Rule", "Description"], rows,
                   [8, 18, 8, 8, 6, 52])
    o.append("Encodings")
    o.append("---------")
    o.append("")
    rows = [[g, k, str(v), d] for g, k, v, d in enums]
    o += rst_table(["Code", "Name", "Value", "Meaning"], rows, [10, 18, 6, 66])
    o.append("Register fields")
    o.append("---------------")
    o.append("")
    for r in regs:
        o.append(".. rubric:: %s (0x%03X, %s)" % (r["name"], r["ofs"], r["block"]))
        o.append("")
        rows = []
        for f in r["fields"]:
            bits = "%d" % f["lsb"] if f["w"] == 1 else "%d:%d" % (f["msb"], f["lsb"])
            if isinstance(f["reset"], dict):
                rv = ", ".join("%s %d" % (k.lower(), v) for k, v in f["reset"].items())
            else:
                rv = "0x%X" % f["reset"] if f["reset"] > 9 else str(f["reset"])
            d = f["desc"]
            if f["range"]:
                d += " (legal %d to %d; other values give PSLVERR)" % f["range"]
            rows.append([bits, f["name"], f["access"], rv, d])
        o += rst_table(["Bits", "Field", "Access", "Reset", "Description"], rows,
                       [8, 18, 8, 14, 52])
    return "\n".join(o)


def main():
    consts, enums, regs = load()
    check(consts, regs)
    outs = {"sw/fv_venc_regs.h": gen_c(consts, enums, regs),
            "rtl/include/fv_regs.vh": gen_v(consts, enums, regs),
            "doc/registers_table.rst": gen_rst(consts, enums, regs)}
    stale = 0
    for path, text in outs.items():
        full = os.path.join(ROOT, path)
        if "--check" in sys.argv[1:]:
            old = open(full).read() if os.path.exists(full) else None
            if old != text:
                sys.stderr.write("gen_regs: %s is stale\n" % path)
                stale = 1
        else:
            with open(full, "w") as f:
                f.write(text)
    return stale


if __name__ == "__main__":
    sys.exit(main())
