#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them against their tests."""
import argparse
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys

from run_tests import known_issues

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
SKIP_FILES = {"bpsw_pkg.sv", "bpsw_ram_1p.sv", "bpsw_ram_1r1w.sv"}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"(?<![<>=!])<(?![<=])", "<="),
    ("control", r"(?<![<>=!])>(?![>=])", ">="),
    ("control", r"<=(?=\s*[\w(])(?!.*<=)", "<"),
    ("control", r"\bif \(", "if (!"),
    ("data", r"\+ 1\b", "- 1"),
    ("data", r"- 1\b", "+ 1"),
    ("data", r"(?<![|&])\|(?![|=])", "&"),
    ("data", r"(?<![|&])&(?![&=])", "|"),
    ("data", r"\^", "|"),
    ("data", r"1'b1\b", "1'b0"),
    ("data", r"1'b0\b", "1'b1"),
    ("data", r"~", ""),
]


def unit_of(path):
    name = os.path.basename(path)[:-3]
    m = re.match(r"bpsw_([a-z]+)", name)
    return m.group(1) if m else name


def candidates():
    """Yield (file, line number, text, kind, new text) for every line an operator applies to."""
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or name in SKIP_FILES:
            continue
        rel = os.path.join("rtl", name)
        in_asserts = False
        for num, text in enumerate(open(os.path.join(ROOT, rel)), 1):
            text = text.rstrip("\n")
            if "ifndef SYNTHESIS" in text:
                in_asserts = True
            if in_asserts:
                if text.strip().startswith("`endif"):
                    in_asserts = False
                continue
            code = text.split("//")[0]
            if not code.strip() or re.match(r"\s*(input|output|logic|localparam|parameter|typedef)\b", code):
                continue
            for kind, pat, rep in OPERATORS:
                # A nonblocking assignment is not a comparison
                if pat == r"<=(?=\s*[\w(])(?!.*<=)" and re.match(r"\s*[\w.\[\]:+\-' ]*?\s<=", code):
                    continue
                if re.search(pat, code):
                    new = code[:0] + re.sub(pat, rep, code, count=1) + text[len(code):]
                    if new != text:
                        yield rel, num, text, kind, new
                        break


def read_table():
    rows = []
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(HEADER, line.rstrip("\n").split("\t"))))
    return rows


def draw(count, tests):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken and unit_of(c[0]) in tests]
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True, check=True).stdout.split()
    want = {"control": count // 2, "data": count - count // 2}
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for index in order:
        rel, num, text, kind, new = pool[int(index)]
        if want[kind] == 0:
            continue
        want[kind] -= 1
        rows.append({"id": f"M{next_id:02d}", "unit": unit_of(rel), "file": rel, "line": str(num),
                     "kind": kind, "old": text.strip(), "new": new.strip(),
                     "test": tests[unit_of(rel)], "note": ""})
        next_id += 1
        if not any(want.values()):
            break
    with open(TABLE, "w") as f:
        f.write("# Deliberate test bugs: one-line RTL mutants, each applied to a copy of the design only.\n")
        f.write("# Drawn by scripts/mutants.py draw (shuf over candidate lines); rows are only ever added.\n")
        f.write("\t".join(HEADER) + "\n")
        for r in rows:
            f.write("\t".join(r.get(h, "") for h in HEADER) + "\n")
    print(f"table has {len(rows)} mutants")


def run_one(r, out):
    """Apply one mutant to a copy of the tree and run its test; return (killed, message)."""
    work = os.path.join(out, r["id"])
    shutil.rmtree(work, ignore_errors=True)
    for d in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, d), os.path.join(work, d))
    path = os.path.join(work, r["file"])
    lines = open(path).read().split("\n")
    num = int(r["line"]) - 1
    if num >= len(lines) or lines[num].strip() != r["old"]:
        shutil.rmtree(work, ignore_errors=True)
        return False, f"line {r['file']}:{r['line']} no longer matches its old text"
    indent = lines[num][: len(lines[num]) - len(lines[num].lstrip())]
    lines[num] = indent + r["new"]
    open(path, "w").write("\n".join(lines))
    res = subprocess.run([sys.executable, "scripts/run_tests.py", "--filter", f"^{r['test']}$",
                          "--jobs", "1", "--out", os.path.join(work, "sim")],
                         cwd=work, capture_output=True, text=True)
    text = res.stdout + res.stderr
    shutil.rmtree(work, ignore_errors=True)
    if re.search(r"build \S+ failed", text):
        return False, "mutant does not build, which is no kill"
    if "wall-clock time-out" in text:
        return False, "wall-clock time-out, which is no kill"
    if res.returncode != 0 and re.search(r"^FAIL ", text, re.M):
        return True, "killed"
    return False, "SURVIVED"


def run(out, only_units, jobs):
    rows = read_table()
    if not rows:
        sys.exit("no mutants in the table")
    todo = []
    for r in rows:
        if only_units and r["unit"] not in only_units:
            continue
        if r["note"].startswith("waived"):
            print(f"{r['id']} waived: {r['note']}")
            continue
        todo.append(r)
    known = known_issues()
    killed = survived = listed = 0
    with cf.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_one, r, out): r for r in todo}
        for fut in cf.as_completed(futures):
            r = futures[fut]
            ok, msg = fut.result()
            if not ok and r["id"] in known:
                msg += f" (known issue: {known[r['id']]})"
                listed += 1
            elif ok:
                killed += 1
            else:
                survived += 1
            print(f"{r['id']} {r['unit']} {r['file']}:{r['line']} against {r['test']}: {msg}", flush=True)
    if listed:
        print(f"{listed} mutants not killed are listed as known issues")
    print(f"{killed} passed, {survived} failed")
    sys.exit(1 if survived else 0)


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--test", action="append", default=[], help="unit=test, the test that must catch it")
    r = sub.add_parser("run")
    r.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--unit", action="append", default=[])
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    opts = ap.parse_args()
    if opts.cmd == "draw":
        draw(opts.count, dict(t.split("=", 1) for t in opts.test))
    else:
        run(opts.out, set(opts.unit), opts.jobs)


if __name__ == "__main__":
    main()
