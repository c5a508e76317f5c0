#!/usr/bin/env python3
"""Bottom-up ASAP7 synthesis and whole-design timing of one configuration (make synth).

Steps (doc/integration.rst, synthesis):
  1. Yosys elaborates the configuration's top level with the units as black boxes
     (syn/fv_units.tcl) and lists each unit instance with the parameters it is instantiated with.
  2. Each distinct (unit, parameters) pair is synthesized once by its own ORFS run (the flow's
     VERILOG_TOP_PARAMS), at most --jobs at once; so is the top level with the units as black
     boxes (the reset synchronizers and the wiring of fv_venc and fv_venc_pipe).
  3. OpenSTA reads the unit netlists and the top-level netlist as one hierarchical design, reads
     syn/fv_venc.sdc and times it at the slow corner (syn/sta_top.tcl), so the paths between the
     units are timed; a second run times it at the fast corner for hold.
  4. The summary gives each unit's cells, flip-flops and macro bits (from Yosys's statistics of
     the unit's netlist), the worst setup slack per clock (slow corner), the worst hold slack
     per clock (fast corner), the worst paths between units and the clock-domain crossings that
     do not pass through the crossing cells.

A run is reused when its stamp (unit, parameters, sources, flow settings) is unchanged. The
script fails on a failed run, a missing or unparsed report and a clock without a figure; it does
not fail on negative slack, which the summary states.
"""

import argparse
import concurrent.futures
import gzip
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys

# Unit tops: the modules that rtl/top/fv_venc.v and rtl/top/fv_venc_pipe.v instantiate, except
# the reset synchronizers (GLUE_MODULES), which stay in the top-level run.
UNITS = [
    "fv_md", "fv_fme", "fv_ime", "fv_rfn", "fv_rfc", "fv_tq_mb", "fv_mc", "fv_dbf", "fv_vlc",
    "fv_nal", "fv_nbr", "fv_mem_port", "fv_sch_regs", "fv_sch_cmd", "fv_src", "fv_rc"
]
GLUE_MODULES = ["fv_rst_sync", "fv_sync_2ff"]
TOP_GLUE = ["fv_venc", "fv_venc_pipe"]
CLOCKS = ["core_clk", "axi_aclk", "PCLK"]


def die(msg):
    print(f"fv_synth: error: {msg}", file=sys.stderr)
    sys.exit(1)


def run(cmd, log, env=None, cwd=None, nice=None):
    if nice is not None:
        cmd = ["nice", "-n", str(nice)] + cmd
    with open(log, "w") as fh:
        return subprocess.run(cmd, stdout=fh, stderr=subprocess.STDOUT, env=env, cwd=cwd).returncode


class Flow:

    def __init__(self, args):
        self.root = os.path.abspath(args.root)
        self.cfg = args.config
        self.top = f"fv_venc_{self.cfg}"
        self.flist = f"rtl/fv_venc_{self.cfg}.f"
        self.out = os.path.abspath(args.out)
        self.jobs = args.jobs
        self.nice = args.nice
        self.flow_home = args.flow_home
        self.env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM") or "xterm")
        if not self.env.get("TERM") or self.env["TERM"] == "dumb":
            self.env["TERM"] = "xterm"
        os.makedirs(self.out, exist_ok=True)

    # ------------------------------------------------------------------ ORFS helpers
    def orfs_base(self, work, top, sdc, params="", blackboxes=""):
        return [
            "make", "--no-print-directory", "-C", self.flow_home,
            f"DESIGN_CONFIG={self.root}/syn/config.mk", f"WORK_HOME={work}",
            f"FV_ROOT={self.root}", f"FV_SYNTH_TOP={top}", f"FV_SYNTH_F={self.flist}",
            f"FV_SYNTH_SDC={self.root}/{sdc}", f"FV_SYNTH_PARAMS={params}",
            f"FV_SYNTH_BLACKBOXES={blackboxes}"
        ]

    def orfs_print(self, var):
        cmd = self.orfs_base(os.path.join(self.out, "print"), self.top, "syn/fv_venc.sdc")
        res = subprocess.run(cmd + [f"print-{var}"], capture_output=True, text=True,
                             env=self.env)
        for line in res.stdout.splitlines():
            if line.startswith(f"{var}:"):
                vals = line.split(":", 1)[1].split()
                if not vals:
                    die(f"ORFS variable {var} is empty")
                return vals
        die(f"ORFS did not print {var}: {res.stderr.strip()[-400:]}")

    # ------------------------------------------------------------------ step 1: instances
    def sources(self):
        files = []
        with open(os.path.join(self.root, self.flist)) as fh:
            for line in fh:
                line = line.strip()
                if line.endswith(".v") or line.endswith(".sv"):
                    files.append(line)
        inc = os.path.join(self.root, "rtl", "include")
        files += sorted(
            os.path.relpath(os.path.join(inc, f), self.root) for f in os.listdir(inc)
            if f.endswith(".vh"))
        return sorted(set(files))

    def module_params(self, module):
        """Names of the overridable parameters of a module, from its source file."""
        for f in self.sources():
            text = open(os.path.join(self.root, f)).read()
            m = re.search(r"^\s*module\s+" + module + r"\b(.*?)\)\s*\(", text, re.S | re.M)
            if m:
                names = re.findall(r"\bparameter\b\s*(?:integer|\[[^\]]*\])?\s*(\w+)\s*=",
                                   m.group(1))
                return names
        die(f"module {module} not found in {self.flist}")

    def instances(self, macro_libs):
        jpath = os.path.join(self.out, "instances.json")
        env = dict(self.env, FV_TOP=self.top, FV_FILELIST=self.flist, FV_UNITS=" ".join(UNITS),
                   FV_MACRO_LIBS=" ".join(macro_libs), FV_JSON=jpath)
        log = os.path.join(self.out, "instances.log")
        if run(["yosys", "-q", "-c", os.path.join(self.root, "syn/fv_units.tcl")], log, env=env,
               cwd=self.root) != 0:
            die(f"Yosys elaboration failed, see {log}")
        design = json.load(open(jpath))["modules"]
        found = {}
        for mname, mod in design.items():
            if mod.get("attributes", {}).get("blackbox"):
                continue
            base, _, path = mname.partition("$")
            prefix = path.split(".", 1)[1] + "." if "." in path else ""
            for cname, cell in mod.get("cells", {}).items():
                ctype = cell["type"]
                if ctype.startswith("$"):
                    continue
                cbase = ctype.split("$", 1)[0]
                if cbase in UNITS:
                    pnames = self.module_params(cbase)
                    params = {}
                    for k, v in cell.get("parameters", {}).items():
                        if k in pnames:
                            params[k] = self.param_value(v, k, cname)
                    found[prefix + cname] = (cbase, params)
                elif base in TOP_GLUE and cbase not in GLUE_MODULES + TOP_GLUE:
                    die(f"{mname} instantiates {ctype}, which is neither a unit nor glue")
        missing = set(UNITS) - {m for m, _ in found.values()}
        if missing:
            die(f"units not instantiated in {self.top}: {' '.join(sorted(missing))}")
        return found

    @staticmethod
    def param_value(v, name, cell):
        if isinstance(v, int):
            return v
        if re.fullmatch(r"[01]+", v):
            val = int(v, 2)
            if len(v) == 32 and v[0] == "1":
                val -= 1 << 32
            return val
        die(f"parameter {name} of {cell} is not a number: {v!r}")

    # ------------------------------------------------------------------ step 2: ORFS runs
    def stamp(self, module, params, sdc, blackboxes=""):
        h = hashlib.sha256()
        h.update(repr((module, sorted(params.items()), sdc, blackboxes, self.flist,
                       self.flow_home)).encode())
        for f in self.sources() + ["syn/config.mk", sdc]:
            h.update(f.encode())
            h.update(open(os.path.join(self.root, f), "rb").read())
        return h.hexdigest()

    def run_dir(self, name, blackboxes):
        return os.path.join(self.out, "units" if not blackboxes else "", name)

    def is_done(self, name, module, params, sdc, blackboxes=""):
        vdir = self.run_dir(name, blackboxes)
        sfile = os.path.join(vdir, "stamp")
        done = all(os.path.isfile(os.path.join(vdir, f)) for f in ("netlist.v", "stat.txt"))
        return done and os.path.isfile(sfile) and open(sfile).read().strip() == self.stamp(
            module, params, sdc, blackboxes)

    def synth(self, name, module, params, sdc, blackboxes=""):
        """One ORFS synthesis run; returns the folder holding netlist.v and stat.txt."""
        vdir = self.run_dir(name, blackboxes)
        stamp = self.stamp(module, params, sdc, blackboxes)
        if self.is_done(name, module, params, sdc, blackboxes):
            print(f"  {name}: up to date ({vdir})", flush=True)
            return vdir
        # A second instance of this script on the same folder skips a run the first one holds.
        lock = vdir + ".lock"
        try:
            os.makedirs(lock)
        except FileExistsError:
            raise RuntimeError(f"{name}: run held by another process ({lock})")
        try:
            return self.synth_locked(name, module, params, sdc, blackboxes, vdir, stamp)
        finally:
            os.rmdir(lock)

    def synth_locked(self, name, module, params, sdc, blackboxes, vdir, stamp):
        sfile = os.path.join(vdir, "stamp")
        shutil.rmtree(vdir, ignore_errors=True)
        os.makedirs(vdir)
        work = os.path.join(vdir, "orfs")
        pstr = " ".join(f"{k} {v}" for k, v in sorted(params.items()))
        res = f"{work}/results/asap7/{module}/base/1_2_yosys.v"
        cmd = self.orfs_base(work, module, sdc, pstr, blackboxes) + [res]
        print(f"  {name}: ORFS synthesis started (log {vdir}/orfs.log)", flush=True)
        rc = run(cmd, os.path.join(vdir, "orfs.log"), env=self.env, nice=self.nice)
        rpt = f"{work}/reports/asap7/{module}/base/synth_stat.txt"
        if rc != 0 or not os.path.isfile(res) or not os.path.isfile(rpt):
            raise RuntimeError(f"{name}: ORFS synthesis failed (rc {rc}), see {vdir}/orfs.log")
        os.replace(res, os.path.join(vdir, "netlist.v"))
        shutil.copy(rpt, os.path.join(vdir, "stat.txt"))
        for log in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
            src = f"{work}/logs/asap7/{module}/base/{log}"
            if os.path.isfile(src):
                shutil.copy(src, os.path.join(vdir, log))
        shutil.rmtree(work, ignore_errors=True)
        with open(sfile, "w") as fh:
            fh.write(stamp + "\n")
        with open(os.path.join(vdir, "params.json"), "w") as fh:
            json.dump({"module": module, "params": params}, fh, indent=1, sort_keys=True)
        print(f"  {name}: done", flush=True)
        return vdir

    def port_stubs(self, modules):
        """Port-only Verilog modules of black-boxed units, from the elaborated design."""
        design = json.load(open(os.path.join(self.out, "instances.json")))["modules"]
        text = ""
        for m in modules:
            ports = design[m]["ports"]
            text += f"module {m} ({', '.join(ports)});\n"
            for name, p in ports.items():
                width = len(p["bits"])
                rng = f" [{width - 1}:0]" if width > 1 else ""
                text += f"  {p['direction']}{rng} {name};\n"
            text += "endmodule\n"
        return text

    # ------------------------------------------------------------------ statistics
    @staticmethod
    def lib_cells(libs):
        """Cell name -> 'ff', 'latch' or 'comb', from the liberty files."""
        kinds = {}
        for lib in libs:
            opener = gzip.open if lib.endswith(".gz") else open
            cur = None
            with opener(lib, "rt") as fh:
                for line in fh:
                    m = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                    if m:
                        cur = m.group(1)
                        kinds.setdefault(cur, "comb")
                    elif cur and re.match(r"\s*ff\s*\(", line):
                        kinds[cur] = "ff"
                    elif cur and re.match(r"\s*latch\s*\(", line) and kinds[cur] == "comb":
                        kinds[cur] = "latch"
        if not kinds:
            die("no cells read from the liberty files")
        return kinds

    @staticmethod
    def parse_stat(path, module, kinds, macros):
        """Cells, flip-flops, latches, macros and macro bits of one module's statistics."""
        text = open(path).read()
        sect = re.search(r"^=== " + re.escape(module) + r" ===$(.*?)(?=^=== |\Z)", text,
                         re.S | re.M)
        if not sect:
            die(f"{path}: no statistics of module {module}")
        total = None
        types = {}
        in_cells = False
        for line in sect.group(1).splitlines():
            m = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
            if m:
                total = int(m.group(1))
                in_cells = True
                continue
            if in_cells:
                m = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
                if m:
                    types[m.group(2)] = types.get(m.group(2), 0) + int(m.group(1))
                    continue
                in_cells = False
        if total is None or not types or sum(types.values()) != total:
            die(f"{path}: cell statistics of {module} not parsed")
        res = {"cells": total, "ff": 0, "latch": 0, "macros": 0, "macro_bits": 0,
               "other": 0, "macro_list": {}}
        for t, n in types.items():
            if t in macros:
                m = re.search(r"_(\d+)x(\d+)$", t)
                if not m:
                    die(f"macro {t}: size not in its name")
                res["macros"] += n
                res["macro_bits"] += n * int(m.group(1)) * int(m.group(2))
                res["macro_list"][t] = n
            elif t in kinds:
                if kinds[t] == "ff":
                    res["ff"] += n
                elif kinds[t] == "latch":
                    res["latch"] += n
            elif t in UNITS:
                res["other"] += n
            else:
                die(f"{path}: cell type {t} is neither a library cell nor a unit")
        return res


def parse_sta_summary(path, clocks):
    """Worst path per clock, all FV_PATH records, crossing records."""
    if not os.path.isfile(path):
        die(f"timing summary {path} missing")
    text = open(path).read()
    if not text.rstrip().endswith("FV_END"):
        die(f"{path}: incomplete (no FV_END)")
    paths = []
    xings = []
    xcons = []
    for line in text.splitlines():
        f = line.split()
        try:
            if f[0] == "FV_PATH" and len(f) == 6:
                paths.append((float(f[1]), f[2], f[3], f[4], f[5]))
            elif f[0] == "FV_XING" and len(f) == 6:
                xings.append((float(f[1]), f[2], f[3], f[4], f[5]))
            elif f[0] == "FV_XCON" and len(f) == 4:
                xcons.append((f[1], int(f[2]), int(f[3])))
            elif f == ["FV_END"]:
                pass
            else:
                raise ValueError
        except (ValueError, IndexError):
            die(f"{path}: line not parsed: {line.strip()}")
    worst = {}
    for p in paths:
        if p[1] not in worst or p[0] < worst[p[1]][0]:
            worst[p[1]] = p
    for c in clocks:
        if c not in worst:
            die(f"{path}: no path captured by clock {c}")
    if not xcons:
        die(f"{path}: no crossing constraint recorded")
    return worst, paths, xings, xcons


def parse_slack(path, clocks):
    """Worst setup and hold slack per clock from the FV_SLACK lines of an OpenSTA report."""
    if not os.path.isfile(path):
        die(f"timing report {path} missing")
    slack = {}
    for line in open(path):
        if not line.startswith("FV_SLACK"):
            continue
        f = line.split()
        if len(f) != 4 or f[1] not in ("setup", "hold"):
            die(f"{path}: line not parsed: {line.strip()}")
        try:
            slack[(f[1], f[2])] = None if f[3] == "none" else float(f[3])
        except ValueError:
            die(f"{path}: line not parsed: {line.strip()}")
    for c in clocks:
        for kind in ("setup", "hold"):
            if slack.get((kind, c)) is None:
                die(f"{path}: no {kind} slack of clock {c}")
    return slack


def unit_of(pin, insts):
    """The unit (module) a pin belongs to, 'top' for the top level's cells, 'port' for ports."""
    head = pin.split("/", 1)[0]
    if head in insts:
        return insts[head][0]
    return "top" if "/" in pin else "port"


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--config", default="multicam", choices=["multicam", "sensor"])
    ap.add_argument("--root", default=".")
    ap.add_argument("--out", required=True)
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--nice", type=int, default=10, help="niceness of the ORFS runs")
    ap.add_argument("--sta-nice", type=int, default=5, help="niceness of the OpenSTA run")
    ap.add_argument("--flow-home", default=os.environ.get("FLOW_HOME"))
    ap.add_argument("--only-units", action="store_true", help="stop after the unit runs")
    ap.add_argument("--exclude", action="append", default=[], metavar="MODULE",
                    help="do not start this unit's run (no timing unless its run is up to date)")
    ap.add_argument("--path-count", type=int, default=2000,
                    help="endpoints per path group whose worst path the summary classifies")
    ap.add_argument("--stub", action="append", default=[], metavar="MODULE",
                    help="time the design with this unit as a port-only stub when its run is not"
                    " up to date: its inside and the paths through its ports are not timed, and"
                    " the script fails at the end")
    ap.add_argument("--reverse", action="store_true",
                    help="start the unit runs smallest first (a second instance on the same"
                    " folder then meets the first one halfway)")
    ap.add_argument("--plan", action="store_true",
                    help="list the unit instances and the runs needed, then stop")
    args = ap.parse_args()
    if not args.flow_home:
        die("FLOW_HOME is not set")
    fl = Flow(args)

    wc_libs = fl.orfs_print("WC_LIB_FILES")
    bc_libs = fl.orfs_print("BC_LIB_FILES")
    macro_libs = fl.orfs_print("ADDITIONAL_LIBS")
    macros = {os.path.splitext(os.path.basename(m))[0] for m in macro_libs}

    print(f"fv_synth: {fl.top}: unit instances and their parameters", flush=True)
    insts = fl.instances(macro_libs)
    variants = {}
    for path, (module, params) in sorted(insts.items()):
        key = (module, tuple(sorted(params.items())))
        variants.setdefault(key, []).append(path)
    per_module = {}
    for module, _ in variants:
        per_module[module] = per_module.get(module, 0) + 1
    for module, n in per_module.items():
        if n > 1:
            die(f"{module} is instantiated with {n} different parameter sets: each needs its own"
                " netlist module name, which this flow does not yet make")
    with open(os.path.join(fl.out, "units.json"), "w") as fh:
        json.dump({p: {"module": m, "params": prm} for p, (m, prm) in insts.items()}, fh,
                  indent=1, sort_keys=True)

    # The short top-level run first, then the units, largest first (UNITS order), so that the
    # long runs overlap the short ones.
    jobs = [] if args.only_units else [("top", fl.top, {}, "syn/fv_venc.sdc", " ".join(UNITS))]
    for (module, params), paths in sorted(variants.items(), key=lambda kv: UNITS.index(kv[0][0]),
                                          reverse=args.reverse):
        jobs.append((module, module, dict(params), "syn/fv_unit.sdc", ""))
    no_sta = args.only_units
    stubs = [j[0] for j in jobs if j[0] in args.stub and not fl.is_done(*j)]
    jobs = [j for j in jobs if j[0] not in stubs]
    excluded = [j for j in jobs if j[0] in args.exclude]
    if any(not fl.is_done(*j) for j in excluded):
        jobs = [j for j in jobs if j[0] not in args.exclude]
        no_sta = True
    if args.plan:
        for name, module, params, sdc, bbox in jobs:
            paths = [p for p, (m, _) in insts.items() if m == module] or [fl.top]
            state = "up to date" if fl.is_done(name, module, params, sdc, bbox) else "to run"
            print(f"  {name:<12} {' '.join(paths):<26} {state}: "
                  + " ".join(f"{k}={v}" for k, v in sorted(params.items())))
        return
    print(f"fv_synth: {len(jobs)} ORFS synthesis runs, {args.jobs} at once", flush=True)
    dirs = {}
    errors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futs = {pool.submit(fl.synth, *j): j[0] for j in jobs}
        for fut in concurrent.futures.as_completed(futs):
            try:
                dirs[futs[fut]] = fut.result()
            except RuntimeError as e:
                errors.append(str(e))
                print(f"  {e}", flush=True)
    if errors:
        die(f"{len(errors)} synthesis runs failed")
    if no_sta:
        print("fv_synth: runs done; timing not run (--only-units, or an excluded unit's run is"
              " not up to date)")
        return

    # Statistics
    kinds = Flow.lib_cells(wc_libs)
    stats = {}
    for module in UNITS:
        if module in stubs:
            continue
        stats[module] = Flow.parse_stat(os.path.join(dirs[module], "stat.txt"), module, kinds,
                                        macros)
    stats["top"] = Flow.parse_stat(os.path.join(dirs["top"], "stat.txt"), fl.top, kinds, macros)

    # Top-level netlist for OpenSTA: the unit instances lose their parameter values (the unit
    # netlists are already specialized, and OpenSTA's reader takes no parameter overrides).
    top_v = os.path.join(fl.out, "top_netlist.v")
    text = open(os.path.join(dirs["top"], "netlist.v")).read()
    text, n = re.subn(r"^(\s*)(" + "|".join(UNITS) + r")\s+#\(.*?^\s*\)\s*(\S+)\s*\(",
                      r"\1\2 \3 (", text, flags=re.S | re.M)
    if n != len(insts):
        die(f"top-level netlist: {n} unit instances found, {len(insts)} expected")
    with open(top_v, "w") as fh:
        fh.write(text)

    sta_dir = os.path.join(fl.out, "sta")
    os.makedirs(sta_dir, exist_ok=True)
    netlists = [os.path.join(dirs[m], "netlist.v") for m in UNITS if m not in stubs] + [top_v]
    if stubs:
        stub_v = os.path.join(fl.out, "stubs.v")
        with open(stub_v, "w") as fh:
            fh.write(fl.port_stubs(stubs))
        netlists.append(stub_v)
    report = os.path.join(sta_dir, "timing_wc.rpt")
    summary = os.path.join(sta_dir, "summary.txt")
    for f in (report, summary):
        if os.path.exists(f):
            os.remove(f)
    env = dict(fl.env, FV_LIBS=" ".join(wc_libs), FV_NETLISTS=" ".join(netlists),
               FV_TOP=fl.top, FV_SDC=os.path.join(fl.root, "syn/fv_venc.sdc"),
               FV_REPORT=report, FV_SUMMARY=summary, FV_PATH_COUNT=str(args.path_count))
    print(f"fv_synth: OpenSTA of the assembled top level (log {sta_dir}/sta.log)", flush=True)
    rc = run(["sta", "-no_init", "-no_splash", "-exit", os.path.join(fl.root, "syn/sta_top.tcl")],
             os.path.join(sta_dir, "sta.log"), env=env, nice=args.sta_nice)
    if rc != 0:
        die(f"OpenSTA failed (rc {rc}), see {sta_dir}/sta.log")
    if not os.path.isfile(report) or "worst slack" not in open(report).read():
        die(f"{report}: missing or without the worst slack")
    slack, paths, xings, xcons = parse_sta_summary(summary, CLOCKS)
    empty = [c for c in xcons if c[1] == 0 or c[2] == 0]

    # Hold at the fast corner: the same design and SDC with the fast corner's libraries
    report_bc = os.path.join(sta_dir, "timing_bc.rpt")
    summary_bc = os.path.join(sta_dir, "summary_bc.txt")
    for f in (report_bc, summary_bc):
        if os.path.exists(f):
            os.remove(f)
    env_bc = dict(env, FV_LIBS=" ".join(bc_libs), FV_REPORT=report_bc, FV_SUMMARY=summary_bc)
    print(f"fv_synth: OpenSTA at the fast corner (log {sta_dir}/sta_bc.log)", flush=True)
    rc = run(["sta", "-no_init", "-no_splash", "-exit", os.path.join(fl.root, "syn/sta_top.tcl")],
             os.path.join(sta_dir, "sta_bc.log"), env=env_bc, nice=args.sta_nice)
    if rc != 0:
        die(f"OpenSTA at the fast corner failed (rc {rc}), see {sta_dir}/sta_bc.log")
    hold_bc = parse_slack(report_bc, CLOCKS)

    # Summary
    lines = [f"Synthesis of {fl.top}, bottom-up (ASAP7, ORFS), timing by OpenSTA with "
             "syn/fv_venc.sdc, setup at the slow corner, hold at the fast corner (data paths; ps)",
             ""]
    lines.append(f"{'unit':<14} {'instance':<24} {'cells':>9} {'flip-flops':>10} "
                 f"{'macros':>6} {'macro bits':>11}")
    tot = {"cells": 0, "ff": 0, "macros": 0, "macro_bits": 0}
    inst_of = {m: p for p, (m, _) in insts.items()}
    for module in UNITS + ["top"]:
        if module in stubs:
            lines.append(f"{module:<14} {inst_of[module]:<24} not synthesized: port-only stub, "
                         "not timed")
            continue
        s = stats[module]
        cells = s["cells"] - s["other"] - s["macros"]
        inst = inst_of.get(module, "(top level, wiring)")
        lines.append(f"{module:<14} {inst:<24} {cells:>9,} {s['ff']:>10,} {s['macros']:>6,} "
                     f"{s['macro_bits']:>11,}")
        tot["cells"] += cells
        tot["ff"] += s["ff"]
        tot["macros"] += s["macros"]
        tot["macro_bits"] += s["macro_bits"]
    lines.append(f"{'total':<14} {'':<24} {tot['cells']:>9,} {tot['ff']:>10,} "
                 f"{tot['macros']:>6,} {tot['macro_bits']:>11,}")
    lines.append("(cells: standard cells, flip-flops included, macros excluded)")
    lines.append("")
    lines.append("Worst setup slack per clock (capture clock; slack, start -> end):")
    for c in CLOCKS:
        s, _, _, a, b = slack[c]
        state = "VIOLATED" if s < 0 else "MET"
        lines.append(f"  {c:<9} {s:>9.1f} {state:<8} {a} -> {b}")
    lines.append("Worst hold slack per clock at the fast corner (capture clock; sta/timing_bc.rpt):")
    for c in CLOCKS:
        h = hold_bc[("hold", c)]
        lines.append(f"  {c:<9} {h:>9.1f} {'VIOLATED' if h < 0 else 'MET'}")
    lines.append("")
    # Paths between units, among the worst path to each of the worst endpoints of every clock
    inter = {}
    for s, ec, sc, a, b in paths:
        ua, ub = unit_of(a, insts), unit_of(b, insts)
        if ua != ub and ((ua, ub) not in inter or s < inter[(ua, ub)][0]):
            inter[(ua, ub)] = (s, ec, a, b)
    nviol = sum(1 for p in paths if p[0] < 0)
    nviol_inter = sum(1 for p in paths
                      if p[0] < 0 and unit_of(p[3], insts) != unit_of(p[4], insts))
    lines.append(f"Endpoints classified: {len(paths):,} (the worst {args.path_count:,} of each"
                 f" path group); violating: {nviol:,}, of them between units: {nviol_inter:,}")
    lines.append("Worst path between each pair of units among them (slack, clock, start -> end):")
    if not inter:
        lines.append("  none among the classified endpoints")
    for (ua, ub), (s, ec, a, b) in sorted(inter.items(), key=lambda kv: kv[1][0]):
        lines.append(f"  {ua} -> {ub}: {s:.1f} {ec} {a} -> {b}")
    lines.append("")
    lines.append("Crossing constraints of syn/fv_venc.sdc (objects at the start, at the end):")
    for name, n_from, n_to in xcons:
        note = "" if n_from and n_to else "  NOT APPLIED: no object found"
        lines.append(f"  {name:<8} {n_from:>7,} {n_to:>7,}{note}")
    lines.append(f"Clock-domain crossing paths outside the crossing cells: {len(xings)}")
    for s, fc, tc, a, b in xings:
        lines.append(f"  {fc} -> {tc}: {s:.1f} {a} -> {b}")
    out = "\n".join(lines) + "\n"
    if stubs:
        out += (f"INCOMPLETE: {' '.join(stubs)} timed as port-only stubs (no netlist): their "
                "inside and the paths through their ports are not timed\n")
    with open(os.path.join(fl.out, "summary.txt"), "w") as fh:
        fh.write(out)
    print(out)
    print(f"Timing report: {report}")
    if stubs:
        die("incomplete: units without netlist")
    if empty:
        die("crossing constraints that found no object: "
            + " ".join(c[0] for c in empty))


if __name__ == "__main__":
    main()
