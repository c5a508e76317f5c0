#!/usr/bin/env python3
"""Coverage report of make coverage: RTL line and branch coverage and the required cover points.

Reads the coverage data files that the tests of a test list wrote into their build folders
(<build root>/<test>/coverage.dat: Verilator --coverage-line and --coverage-user data of a passed
test; dv/run_tests.py renames the file of a failed test to coverage_failed.dat), merges them with
verilator_coverage --write and prints:

- line and branch coverage of every RTL file under rtl/ that has coverage points, per unit folder
  (rtl/<unit>) and in total, against the target (90%). A point counts as hit when any instance
  in any test hit it; points are told apart by file, line, column and kind (Verilator's 'line'
  points are statement blocks, its 'branch' points the arms of if and case statements and of
  the conditional operator);
- the RTL files with procedural code that no test elaborated (no coverage points at all);
- the covergroup bins of a bins file (one <covergroup>.<coverpoint>.<bin> per line) that the
  merged data of the selected tests (name prefix) must hit.

Exclusions (dv/coverage/exclusions) remove points that cannot be reached by design; every entry
needs a reason and must match at least one point. Known misses (dv/coverage/known_misses) accept
a figure below the target or a missed bin; each key must also stand in doc/known-issues.rst.

The exit status is non-zero on a missing data file (a test of the list that builds RTL and is not
a known failure), a tool failure, an unparsed line of the data, the exclusion or known-miss file,
and on every miss that is not a known miss.
"""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.dont_write_bytecode = True  # no __pycache__ in the source tree
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402  (the runner's list and known-failure parsers)

RTL_CMD = re.compile(r"fv_ut_dpi_run\.sh|fv_env_run\.sh")
PROCEDURAL = re.compile(r"^\s*(always|always_ff|always_comb|always_latch|initial)\b")
KINDS = ("line", "branch")
MISSES_USED = set()  # known misses that a figure or bin of this run needed


def known_miss(key, misses):
    """The reason of the known miss whose key (a glob pattern) matches key, or None."""
    for pattern, reason in misses.items():
        if fnmatch.fnmatchcase(key, pattern):
            MISSES_USED.add(pattern)
            return reason
    return None


class CoverageError(Exception):
    """A check that cannot run or a malformed input: the target fails."""


def read_data(path):
    """Yield (fields, count) of each point of a Verilator coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for lineno, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if lineno == 1:
                if not line.startswith("# SystemC::Coverage"):
                    raise CoverageError(f"{path}:1: not a coverage data file")
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
            if not match:
                raise CoverageError(f"{path}:{lineno}: unparsed line: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    if "\x02" not in item:
                        raise CoverageError(f"{path}:{lineno}: unparsed field: {item[:40]}")
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(match.group(2))


def merge(files, out):
    """Merge data files with verilator_coverage; return the merged file."""
    cmd = ["verilator_coverage", "--write", out] + files
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, check=False)
    if proc.returncode != 0 or not os.path.isfile(out) or \
            re.search(r"%(Error|Warning)", proc.stdout + proc.stderr):
        raise CoverageError("verilator_coverage --write failed: "
                            + (proc.stdout + proc.stderr).strip()[-400:])
    return out


def rel_file(name):
    """The repository-relative path of a point's file."""
    if os.path.isabs(name):
        name = os.path.relpath(name, ROOT)
    return os.path.normpath(name)


def norm_text(text):
    """A source line with comments dropped and white space collapsed, for exclusions."""
    return " ".join(text.split("//", 1)[0].split())


def parse_exclusions(path):
    """Entries 'file | kind | source text | reason'; kind is line, branch, a Verilator point
    name (block, if, else, elsif, case...) or function (the whole function whose header line
    is the source text)."""
    entries = []
    with open(path, encoding="utf-8") as handle:
        for lineno, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [p.strip() for p in line.rstrip("\n").split("|", 3)]
            if len(parts) != 4 or not all(parts):
                raise CoverageError(f"{path}:{lineno}: expected 'file | kind | source text | "
                                    "reason', every field filled")
            entries.append({"where": f"{path}:{lineno}", "file": parts[0], "kind": parts[1],
                            "text": norm_text(parts[2]), "reason": parts[3], "points": 0})
    return entries


def parse_known_misses(path, issues_text):
    """Entries '<key> <reason>'; key: line:<scope>, branch:<scope> (scope rtl/<unit> or total),
    file:<rtl file>, bin:<covergroup>.<coverpoint>.<bin>, each part a glob pattern."""
    misses = {}
    with open(path, encoding="utf-8") as handle:
        for lineno, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) != 2 or not re.fullmatch(r"(line|branch|file|bin):\S+", fields[0]):
                raise CoverageError(f"{path}:{lineno}: expected '<line|branch|file|bin>:<scope>"
                                    " <reason>'")
            if fields[0] not in issues_text:
                raise CoverageError(f"{path}:{lineno}: {fields[0]} is not listed in "
                                    "doc/known-issues.rst")
            misses[fields[0]] = fields[1]
    return misses


def select_data(opts, tests, known_fail):
    """The data files of the tests that build RTL; raise on a missing one."""
    files, missing, notes = [], [], []
    for test in tests:
        if test.kind == "cmd" and not RTL_CMD.search(" ".join(test.args)):
            continue
        folder = os.path.join(opts.build_root, test.name)
        data = os.path.join(folder, "coverage.dat")
        if os.path.isfile(data) and os.path.getsize(data) > 0:
            files.append((test.name, data))
        elif test.name in known_fail:
            notes.append(f"not counted: {test.name} (known failure, no data of a passed run)")
        elif os.path.isfile(os.path.join(folder, "coverage_failed.dat")):
            missing.append(f"{test.name}: the test failed (coverage_failed.dat)")
        else:
            missing.append(f"{test.name}: no {os.path.relpath(data, ROOT)}")
    return files, missing, notes


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def meets(hit, total, target):
    """A figure meets the target; a scope without points of a kind has nothing to miss."""
    return total == 0 or hit * 100 >= target * total


def rtl_points(merged, exclusions, sources):
    """Points of the RTL under rtl/: {(file, line, col, type, kind): hits}; marks exclusions."""
    points = collections.defaultdict(int)
    for fields, count in read_data(merged):
        kind = fields.get("t")
        if kind not in KINDS:
            continue
        name = rel_file(fields.get("f", ""))
        if not name.startswith("rtl/"):
            continue
        key = (name, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += count
    for name in {key[0] for key in points} | {entry["file"] for entry in exclusions}:
        if name not in sources:
            with open(os.path.join(ROOT, name), encoding="utf-8", errors="replace") as handle:
                sources[name] = handle.read().splitlines()
    for entry in exclusions:
        # kind function: every point from the function's header line to its endfunction
        entry["ranges"] = []
        if entry["kind"] == "function":
            lines = sources[entry["file"]]
            for first, text in enumerate(lines, 1):
                if norm_text(text) == entry["text"]:
                    last = next((n for n in range(first, len(lines) + 1)
                                 if re.match(r"\s*endfunction\b", lines[n - 1])), first)
                    entry["ranges"].append((first, last))
    excluded = set()
    for key in points:
        name, line, _, kind, comment = key
        text = norm_text(sources[name][line - 1]) if 0 < line <= len(sources[name]) else ""
        for entry in exclusions:
            if entry["file"] != name:
                continue
            if entry["kind"] == "function":
                hit = any(first <= line <= last for first, last in entry["ranges"])
            else:
                hit = entry["kind"] in (kind, comment) and entry["text"] == text
            if hit:
                entry["points"] += 1
                excluded.add(key)
    return points, excluded


def report_rtl(opts, points, excluded, sources, misses, out):
    """Print per file, unit and total figures; return the list of unaccepted misses."""
    per_file = {key[0]: {k: [0, 0] for k in KINDS} for key in points}
    uncovered = []
    for key, count in sorted(points.items()):
        if key in excluded:
            continue
        name, line, _, kind, comment = key
        per_file[name][kind][1] += 1
        if count:
            per_file[name][kind][0] += 1
        else:
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            uncovered.append(f"{name}:{line}: {kind} {comment}: {text}")
    units = collections.defaultdict(lambda: {k: [0, 0] for k in KINDS})
    total = {k: [0, 0] for k in KINDS}
    for name, figs in per_file.items():
        for kind in KINDS:
            for acc in (units["/".join(name.split("/")[:2])][kind], total[kind]):
                acc[0] += figs[kind][0]
                acc[1] += figs[kind][1]

    def row(label, figs):
        cells = [f"{kind} {figs[kind][0]}/{figs[kind][1]} {percent(*figs[kind]):5.1f}%"
                 for kind in KINDS]
        return f"{label:<40} " + "   ".join(cells)

    lines = ["RTL coverage per file (hit/points):"]
    lines += ["  " + row(name, per_file[name]) for name in sorted(per_file)]
    lines.append(f"RTL coverage per unit folder and in total, target {opts.target}% of lines and"
                 " of branches:")
    failures = []
    for scope, figs in sorted(units.items()) + [("total", total)]:
        verdicts = []
        for kind in KINDS:
            if meets(*figs[kind], opts.target):
                continue
            key = f"{kind}:{scope}"
            reason = known_miss(key, misses)
            if reason:
                verdicts.append(f"{kind} BELOW TARGET (known miss: {reason})")
            else:
                verdicts.append(f"{kind} BELOW TARGET")
                failures.append(f"{key} {percent(*figs[kind]):.1f}% is below {opts.target}%")
        lines.append("  " + row(scope, figs) + ("   " + "; ".join(verdicts) if verdicts else ""))
    with open(os.path.join(out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")
    lines.append(f"{len(uncovered)} points not hit: {os.path.relpath(out, ROOT)}/uncovered.txt")
    print("\n".join(lines))
    return failures, per_file


def report_unelaborated(per_file, misses):
    """RTL files with procedural code but no coverage point: no test elaborated them."""
    failures = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True) +
                       glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        name = os.path.relpath(path, ROOT)
        if name in per_file:
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            if not any(PROCEDURAL.match(line) for line in handle):
                continue
        key = f"file:{name}"
        reason = known_miss(key, misses)
        if reason:
            print(f"NO DATA {name}: no test elaborated its procedural code (known miss: "
                  f"{reason})")
        else:
            print(f"NO DATA {name}: no test elaborated its procedural code")
            failures.append(f"{key}: no coverage data")
    return failures


def report_bins(opts, files, misses, out):
    """Required covergroup bins, from the merged data of the tests named by the prefix."""
    chosen = [data for name, data in files if name.startswith(opts.bins_tests)]
    if not chosen:
        raise CoverageError(f"no coverage data of a test named {opts.bins_tests}* for "
                            f"{os.path.relpath(opts.bins, ROOT)}")
    hits = collections.defaultdict(int)
    for fields, count in read_data(merge(chosen, os.path.join(out, "bins.dat"))):
        if fields.get("t") == "covergroup":
            hits[re.sub(r"^__vlAnonCG_", "", fields.get("h", ""))] += count
    failures, required = [], []
    with open(opts.bins, encoding="utf-8") as handle:
        for line in handle:
            name = line.split("#", 1)[0].strip()
            if name:
                required.append(name)
    if not required:
        raise CoverageError(f"{opts.bins} names no bin")
    for name in required:
        if hits.get(name, 0):
            continue
        note = "" if name in hits else " (not in the data)"
        key = f"bin:{name}"
        reason = known_miss(key, misses)
        if reason:
            print(f"BIN MISSED {name}{note} (known miss: {reason})")
        else:
            print(f"BIN MISSED {name}{note}")
            failures.append(f"{key}: not hit")
    print(f"Cover points of {os.path.relpath(opts.bins, ROOT)}: "
          f"{sum(1 for n in required if hits.get(n, 0))} of {len(required)} hit by "
          f"{len(chosen)} tests named {opts.bins_tests}*")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("--build-root", required=True, help="FV_BUILD_ROOT of the test run")
    parser.add_argument("--list", default="dv/tests.list", help="test list of the run")
    parser.add_argument("--known-fail", default="dv/tests.known_fail")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--known-misses", default="dv/coverage/known_misses")
    parser.add_argument("--bins", default="dv/coverage/fv_venc_enc_cov.bins")
    parser.add_argument("--bins-tests", default="fv_venc_enc_", help="test name prefix")
    parser.add_argument("--target", type=int, default=90, help="percent of lines, branches")
    parser.add_argument("--out", required=True, help="folder of the merged data and report")
    opts = parser.parse_args()
    for attr in ("list", "known_fail", "exclusions", "known_misses", "bins"):
        setattr(opts, attr, os.path.join(ROOT, getattr(opts, attr)))
    opts.build_root = os.path.abspath(opts.build_root)
    opts.out = os.path.abspath(opts.out)
    os.makedirs(opts.out, exist_ok=True)
    try:
        tests = run_tests.parse_list(opts.list)
        known_fail = run_tests.parse_known_fail(opts.known_fail)
        with open(os.path.join(ROOT, "doc", "known-issues.rst"), encoding="utf-8") as handle:
            misses = parse_known_misses(opts.known_misses, handle.read())
        exclusions = parse_exclusions(opts.exclusions)
        files, missing, notes = select_data(opts, tests, known_fail)
        for note in notes:
            print(note)
        if missing:
            raise CoverageError("coverage data missing:\n  " + "\n  ".join(missing))
        if not files:
            raise CoverageError(f"no coverage data for the tests of {opts.list}")
        # Every input line must parse: verilator_coverage itself skips lines it cannot read.
        for _, data in files:
            for _ in read_data(data):
                pass
        print(f"Merging the coverage data of {len(files)} tests (of {len(tests)} in "
              f"{os.path.relpath(opts.list, ROOT)})")
        merged = merge([data for _, data in files], os.path.join(opts.out, "coverage.dat"))
        sources = {}
        points, excluded = rtl_points(merged, exclusions, sources)
        if not points:
            raise CoverageError("the merged data holds no line or branch point of rtl/")
        failures = []
        for entry in exclusions:
            print(f"EXCLUDED {entry['points']} points: {entry['file']} {entry['kind']} "
                  f"'{entry['text']}': {entry['reason']}")
            if entry["points"] == 0:
                failures.append(f"{entry['where']}: the exclusion matches no point")
        rtl_failures, per_file = report_rtl(opts, points, excluded, sources, misses, opts.out)
        failures += rtl_failures
        failures += report_unelaborated(per_file, misses)
        failures += report_bins(opts, files, misses, opts.out)
    except (OSError, ValueError, CoverageError) as err:
        print(f"ERROR: {err}")
        print("COVERAGE FAILED")
        return 1
    for key in sorted(set(misses) - MISSES_USED):
        print(f"NOTE: known miss {key} is met now (dv/coverage/known_misses)")
    for failure in failures:
        print(f"MISS: {failure}")
    if failures:
        print(f"COVERAGE FAILED: {len(failures)} misses")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
