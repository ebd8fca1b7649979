#!/usr/bin/env python3
"""Line, branch and cover-point coverage from the Verilator coverage files of make test."""
import argparse
import glob
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import ROOT, known_issues  # noqa: E402

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_record(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, _, value = item.partition("\x02")
            fields[key] = value
    return fields


def load_exclusions(path):
    """Excluded RTL lines: 'file line[-line] reason', every entry with a reason."""
    excluded = {}
    if not os.path.exists(path):
        return excluded
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
            sys.exit(f"{path}:{number}: cannot parse (want: file line[-line] reason)")
        first, _, last = words[1].partition("-")
        excluded.setdefault(words[0], set()).update(range(int(first), int(last or first) + 1))
    return excluded


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", default=os.path.join(ROOT, "build", "sim", "coverage"),
                    help="folder of coverage .dat files written by make test")
    opts = ap.parse_args()

    files = sorted(glob.glob(os.path.join(opts.data, "*.dat")))
    if not files:
        print(f"coverage: no coverage data in {os.path.relpath(opts.data, ROOT)}; run make test first")
        print("0 passed, 1 failed")
        return 1
    print(f"coverage: reading {len(files)} data files", flush=True)

    # Merge every point over instances and tests
    points = {}
    for path in files:
        for line in open(path, errors="replace"):
            match = RECORD.match(line)
            if not match:
                continue
            fields = parse_record(match.group(1))
            kind = fields.get("t")
            source = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
            if kind in ("line", "branch"):
                key = (kind, source, int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
            elif kind == "user":
                key = (kind, source, int(fields.get("l", 0)), "", fields.get("h", "").split(".")[-1])
            else:
                continue
            points[key] = points.get(key, 0) + int(match.group(2))

    excluded = load_exclusions(os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = {}
    covers = []
    for (kind, source, line, _, name), count in sorted(points.items()):
        if kind == "user":
            covers.append((source, line, name, count))
            continue
        if not source.startswith("rtl/") or line in excluded.get(source, ()):
            continue
        entry = per_file.setdefault(source, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        totals[kind][1] += 1
        if count:
            entry[kind][0] += 1
            totals[kind][0] += 1

    # Report per file, then the totals
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    print(f"{'file':40} {'lines':>16} {'branches':>16}")
    for source, entry in sorted(per_file.items()):
        print(f"{source:40} {entry['line'][0]:6}/{entry['line'][1]:<6} {percent(entry['line']):5.1f}%"
              f" {entry['branch'][0]:5}/{entry['branch'][1]:<5} {percent(entry['branch']):5.1f}%")
    line_pct = percent(totals["line"])
    branch_pct = percent(totals["branch"])
    print(f"RTL lines {totals['line'][0]}/{totals['line'][1]} = {line_pct:.1f}%,"
          f" branches {totals['branch'][0]}/{totals['branch'][1]} = {branch_pct:.1f}%,"
          f" target {TARGET:.0f}% each")

    missed_covers = [c for c in covers if c[3] == 0]
    print(f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for source, line, name, _ in missed_covers:
        print(f"  not hit: {name} ({source}:{line})")

    checks = {
        "coverage_lines": line_pct >= TARGET,
        "coverage_branches": branch_pct >= TARGET,
        "coverage_points": bool(covers) and not missed_covers,
    }
    known = known_issues()
    passed = failed = 0
    for name, ok in checks.items():
        if ok:
            passed += 1
            print(f"PASS {name}")
        elif name in known:
            print(f"KNOWN {name} (known issue: {known[name]})")
        else:
            failed += 1
            print(f"FAIL {name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
