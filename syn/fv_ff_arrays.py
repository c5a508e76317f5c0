#!/usr/bin/env python3
"""Flip-flop arrays above a size in one configuration (doc/integration.rst, synthesis).

Yosys elaborates the configuration (syn/fv_ff_arrays.tcl) and keeps its flip-flops; each
flip-flop's output bits are named after the register they implement. The bits of one register
(a vector, or every element of an unpacked array: the indices are dropped) are summed per
instance; every register above --min-bits is listed with its unit (the instance path below the
top level) and size. Fails on a failed elaboration or an unparsed design.
"""
import argparse
import json
import os
import re
import subprocess
import sys


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--config", default="multicam", choices=["multicam", "sensor"])
    ap.add_argument("--out", required=True)
    ap.add_argument("--min-bits", type=int, default=4096)
    ap.add_argument("--flow-home", default=os.environ.get("FLOW_HOME"))
    args = ap.parse_args()
    if not args.flow_home:
        sys.exit("fv_ff_arrays: FLOW_HOME is not set")
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import fv_synth  # the ORFS settings (macro liberty files) of syn/config.mk
    flow = fv_synth.Flow(argparse.Namespace(root=".", config=args.config, out=args.out, jobs=1,
                                            nice=10, flow_home=args.flow_home))
    macro_libs = " ".join(flow.orfs_print("ADDITIONAL_LIBS"))
    top = f"fv_venc_{args.config}"
    os.makedirs(args.out, exist_ok=True)
    jpath = os.path.abspath(os.path.join(args.out, "ff_arrays.json"))
    env = dict(os.environ, TMPDIR="/tmp", FV_TOP=top, FV_FILELIST=f"rtl/{top}.f",
               FV_MACRO_LIBS=macro_libs, FV_JSON=jpath)
    log = os.path.join(args.out, "ff_arrays.log")
    with open(log, "w") as fh:
        rc = subprocess.run(["yosys", "-q", "-c", "syn/fv_ff_arrays.tcl"], stdout=fh,
                            stderr=subprocess.STDOUT, env=env).returncode
    if rc != 0:
        sys.exit(f"fv_ff_arrays: Yosys failed, see {log}")
    design = json.load(open(jpath))["modules"]
    groups = {}
    total_ff = 0
    for mname, mod in design.items():
        if mod.get("attributes", {}).get("blackbox"):
            continue
        _, _, path = mname.partition("$")
        inst = path.split(".", 1)[1] if "." in path else ""
        # A bit can carry several names (a register, the wires and ports assigned from it):
        # names other than ports first, then the shortest. The source line of the flip-flops
        # (the always block) is listed as well, which names the register without doubt.
        ports = set(mod.get("ports", {}))
        bitname = {}
        for wname, w in mod.get("netnames", {}).items():
            if wname.startswith("$") or w.get("hide_name"):
                continue
            rank = (wname in ports, len(wname), wname)
            for b in w["bits"]:
                if isinstance(b, int) and (b not in bitname or rank < bitname[b][0]):
                    bitname[b] = (rank, wname)
        bitname = {b: v[1] for b, v in bitname.items()}
        for cname, cell in mod.get("cells", {}).items():
            if "dff" not in cell["type"]:
                sys.exit(f"fv_ff_arrays: {mname}: unexpected cell {cname} of {cell['type']}")
            q = cell["connections"].get("Q")
            if q is None:
                sys.exit(f"fv_ff_arrays: {mname}: {cname} has no Q")
            src = cell.get("attributes", {}).get("src", "?").split("|")[0]
            src = re.sub(r"(:\d+)\.\d+(-\d+\.\d+)?$", r"\1", src)
            for b in q:
                total_ff += 1
                name = bitname.get(b, "(unnamed)")
                reg = re.sub(r"\[\d+\]", "", name)
                key = (inst, reg)
                n, srcs = groups.get(key, (0, set()))
                srcs.add(src)
                groups[key] = (n + 1, srcs)
    if total_ff == 0:
        sys.exit("fv_ff_arrays: no flip-flops found")
    big = sorted(((n, i, r, srcs) for (i, r), (n, srcs) in groups.items() if n > args.min_bits),
                 reverse=True)
    lines = [f"{top}: {total_ff:,} flip-flop bits; registers of more than {args.min_bits:,} bits"
             " (bits, instance, register, source of its flip-flops):"]
    for n, inst, reg, srcs in big:
        lines.append(f"  {n:>8,}  {inst}  {reg}  {' '.join(sorted(srcs))}")
    if not big:
        lines.append("  none")
    out = "\n".join(lines) + "\n"
    open(os.path.join(args.out, "ff_arrays.txt"), "w").write(out)
    print(out, end="")


if __name__ == "__main__":
    main()
