#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them against their tests."""
import argparse
import concurrent.futures as cf
import difflib
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time

from run_tests import known_issues, parse_lists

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
                if pat == r"<=(?=\s*[\w(])(?!.*<=)" and re.search(
                        r"(^|\)|\belse\b|\bbegin\b)\s*[\w.\[\]:+\-' ]*?\s<=", code):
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


def write_table(rows):
    with open(TABLE, "w") as f:
        f.write("# Deliberate test bugs: one-line RTL mutants, each applied to a copy of the design only.\n")
        f.write("# Drawn by scripts/mutants.py draw (shuf over candidate lines). Later draws only add rows, and a row\n")
        f.write("# leaves only when it does not build or its line is gone.\n")
        f.write("\t".join(HEADER) + "\n")
        for r in rows:
            f.write("\t".join(r.get(h, "") for h in HEADER) + "\n")


def draw(count, total, tests):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken and unit_of(c[0]) in tests]
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True, check=True).stdout.split()
    want = {"control": count // 2, "data": count - count // 2}

    # Fill up to a total, bringing control rows as close to half as the count allows
    if total:
        count = max(0, total - len(rows))
        have = sum(r["kind"] == "control" for r in rows)
        control = min(count, max(0, total // 2 - have))
        want = {"control": control, "data": count - control}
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
    if any(want.values()):
        print(f"too few candidate lines: {want['control']} control and {want['data']} data rows not drawn")
    write_table(rows)
    print(f"table has {len(rows)} mutants, {sum(r['kind'] == 'control' for r in rows)} in control logic")


def git_text(rev, path):
    res = subprocess.run(["git", "show", f"{rev}:{path}"], cwd=ROOT, capture_output=True, text=True)
    return res.stdout.split("\n") if res.returncode == 0 else None


def sync(base, to):
    """Follow every row's line from revision base to revision to.

    A row whose line is gone stays as it is and fails, because its fault must be
    placed by hand on the line that now does the same job.
    """
    rows = read_table()
    moved_count = gone = 0
    for r in rows:
        old = git_text(base, r["file"])
        new = git_text(to, r["file"])
        num = int(r["line"]) - 1
        if old is None or num >= len(old) or old[num].strip() != r["old"]:
            sys.exit(f"{r['id']}: {r['file']}:{r['line']} does not hold its old text at {base}")
        moved = None
        if new is not None:
            matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
            for tag, a0, a1, b0, b1 in matcher.get_opcodes():
                if tag == "equal" and a0 <= num < a1:
                    moved = b0 + num - a0
        if moved is None:
            gone += 1
            print(f"{r['id']} FAIL: {r['file']}:{r['line']} is gone at {to}; put the same fault on the line"
                  " that now does its job, and keep the row")
            continue
        if moved != num:
            moved_count += 1
            print(f"{r['id']} {r['file']}:{r['line']} moved to line {moved + 1}")
            r["line"] = str(moved + 1)
    write_table(rows)
    print(f"table has {len(rows)} mutants, {moved_count} moved")
    print(f"{len(rows) - gone} passed, {gone} failed")
    sys.exit(1 if gone else 0)


def apply_row(row, tree):
    """Apply one row to the copy of rtl/ under tree; None when its line no longer holds the old text."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    num = int(row["line"]) - 1
    if num >= len(lines) or lines[num].strip() != row["old"]:
        return None
    indent = lines[num][: len(lines[num]) - len(lines[num].lstrip())]
    lines[num] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return path


def flist_sources(flist):
    return [l.split("#")[0].strip() for l in open(flist) if l.split("#")[0].strip()]


EQUIV_RUNS = os.path.join(ROOT, "dv", "formal", "equiv", "runs.txt")


def equiv_settings(ident):
    """Return the engine, module, parameters and black-boxed modules kept for one mutant's proof, or None."""
    if not os.path.exists(EQUIV_RUNS):
        return None
    for line in open(EQUIV_RUNS):
        fields = line.split("#")[0].split()
        if not fields or fields[0] != ident:
            continue
        if len(fields) < 3 or fields[1] not in ("eqy", "yosys") or any("=" not in f for f in fields[3:]):
            sys.exit(f"{ident}: cannot read its line in dv/formal/equiv/runs.txt: {line.strip()}")
        params = [f for f in fields[3:] if not f.startswith("blackbox=")]
        boxes = [m for f in fields[3:] if f.startswith("blackbox=") for m in f.split("=", 1)[1].split(",") if m]
        return fields[1], fields[2], params, boxes
    return None


def run_logged(cmd, log, prefix, show, step=None):
    """Run a tool, keep its whole output in log and print the lines that show progress.

    Lines that match step are only counted, and every thousandth is shown.
    """
    began = time.monotonic()
    steps = 0
    with open(log, "w") as f, subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                               text=True) as proc:
        for line in proc.stdout:
            f.write(line)
            if re.search(show, line):
                print(f"{prefix}: {time.monotonic() - began:5.0f} s {line.strip()}", flush=True)
            elif step and re.search(step, line):
                steps += 1
                if steps % 1000 == 0:
                    print(f"{prefix}: {time.monotonic() - began:5.0f} s {steps} points tried", flush=True)
    return proc.returncode, open(log).read()


def cell_counts(path):
    """Cell counts by type from a stat -json report, or None when it is missing."""
    try:
        text = open(path).read()
        report = json.loads(text[text.index("{"):])
    except (OSError, ValueError):
        return None
    module = next(iter(report.get("modules", {}).values()), {})
    return module.get("num_cells_by_type")


def equiv(ident, out, engine=None, top=None, params=(), nomatch=(), jobs=2, boxes=()):
    """Prove one mutant's module equal to the original, with eqy or with Yosys's equiv passes."""
    row = next((r for r in read_table() if r["id"] == ident), None)
    if row is None:
        sys.exit(f"no mutant {ident}")
    kept = equiv_settings(ident)
    if kept:
        engine = engine or kept[0]
        top = top or kept[1]
        params = list(params) or kept[2]
        boxes = list(boxes) or kept[3]
    boxes = list(boxes)
    engine = engine or "eqy"
    work = os.path.join(out, f"{ident}_equiv")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, side, "rtl"))
    if apply_row(row, os.path.join(work, "gate")) is None:
        sys.exit(f"{ident}: {row['file']}:{row['line']} no longer matches its old text")

    # Read the module's own file list, else its unit's, else one that lists the mutated file
    top = top or os.path.basename(row["file"])[:-3]
    lists = [os.path.join(ROOT, "rtl", f"{top}.f"), os.path.join(ROOT, "rtl", f"bpsw_{row['unit']}.f")]
    lists += sorted(f for f in glob.glob(os.path.join(ROOT, "rtl", "*.f")) if row["file"] in flist_sources(f))
    flist = next((f for f in lists if os.path.exists(f)), None)
    if flist is None:
        sys.exit(f"{ident}: no file list holds {row['file']}")
    sources = flist_sources(flist)
    if row["file"] not in sources:
        sources.append(row["file"])
    for box in boxes:
        if f"rtl/{box}.sv" == row["file"]:
            sys.exit(f"{ident}: the mutated module {box} cannot be a black box")
        if f"rtl/{box}.sv" not in sources:
            sys.exit(f"{ident}: no file of {flist} holds the black box {box}")

    # A black-boxed instance is cut out of both sides alike. Its outputs become
    # inputs that both sides share and its inputs become outputs that must agree,
    # so the proof covers the rest of the module whatever the instance holds.
    def frontend(side):
        files = " ".join(os.path.join(work, side, n) for n in sources)
        overrides = "".join(f" -G {p}" for p in params)
        cuts = "".join(f" --blackboxed-module {b}" for b in boxes)
        return f"read_slang -D SYNTHESIS --ignore-assertions --top {top}{overrides}{cuts} {files}\n"

    evert = f"expose -evert {top}\n" if boxes else ""

    # Leave the assigned signal and the named ones unmatched, so that each is
    # proved through the logic that reads it
    signal = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", row["old"])
    keywords = {"for", "if", "else", "begin", "end", "return", "case", "unique", "priority"}
    names = ([signal.group(1)] if signal and signal.group(1) not in keywords else []) + list(nomatch)

    print(f"{ident}: {engine} on {top} ({row['file']}:{row['line']}),"
          f" parameters {' '.join(params) or 'default'}, black boxes {' '.join(boxes) or 'none'},"
          f" unmatched {' '.join(names) or 'none'}, work folder {work}", flush=True)
    began = time.monotonic()
    if engine == "yosys":
        proved = equiv_yosys(ident, work, top, frontend, names, evert)
    else:
        proved = equiv_eqy(ident, work, top, frontend, names, jobs, evert)
    print(f"{ident}: {time.monotonic() - began:.0f} s in all")
    print(f"{ident}: {'equivalent' if proved else 'not proved equivalent'}")
    sys.exit(0 if proved else 1)


def equiv_eqy(ident, work, top, frontend, names, jobs, evert=""):
    with open(os.path.join(work, f"{ident}.eqy"), "w") as f:
        for side in ("gold", "gate"):
            f.write(f"[{side}]\n{frontend(side)}prep -top {top}\n{evert}memory_map\n\n")
        f.write("[match *]\n")
        for name in names:
            f.write(f"gold-nomatch {name}\ngate-nomatch {name}\n")
        f.write("\n[strategy sat]\nuse sat\ndepth 10\n\n")
        f.write("[strategy pdr]\nuse sby\nengine abc pdr\n")
    code, text = run_logged(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(work, "job"),
                             os.path.join(work, f"{ident}.eqy")], os.path.join(work, "eqy.log"), ident,
                            r"Proved equivalence|Could not prove|Successfully proved|Failed to prove")
    print(f"{ident}: eqy exit {code}")
    return code == 0 and re.search(r"Successfully proved designs equivalent", text) is not None


def equiv_yosys(ident, work, top, frontend, names, evert=""):
    # Elaborate each side alone and fold its constants, then match the two by
    # name. Every matched signal gets an equivalence point, and each point is
    # first tried from its own cone over two cycles. equiv_induct is not used,
    # because it only shows that copies which agree for some cycles stay equal.
    script = os.path.join(work, f"{ident}.ys")
    blacklist = os.path.join(work, "unmatched.txt")
    merged = os.path.join(work, "equiv.il")
    points = os.path.join(work, "points.il")
    open(blacklist, "w").write("".join(f"{name}\n" for name in names))
    # Tie undefined bits to zero on both sides before folding, as two-state
    # simulation reads them. Left as X, folding may resolve a read past the end
    # of a vector whichever way matches the other side, and prove a real fault equal.
    with open(script, "w") as f:
        for side in ("gold", "gate"):
            f.write(f"{frontend(side)}hierarchy -top {top}\nproc\nflatten\n{evert}memory_map\n"
                    f"setundef -zero\nopt_expr\nopt_clean\nrename {top} {side}\n"
                    f"tee -q -o {os.path.join(work, side + '_stat.json')} stat -json\n"
                    f"design -stash {side}\n")
        f.write("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
                f"equiv_make -blacklist {blacklist} gold gate equiv\nhierarchy -top equiv\n"
                f"write_rtlil {points}\nequiv_simple -seq 2\nequiv_status\nwrite_rtlil {merged}\n")
    code, text = run_logged(["yosys", "-s", script], os.path.join(work, "yosys.log"), ident,
                            r"^\d+\. Executing|^ERROR|Proved \d+ previously", r"Trying to prove")

    # Show whether the two sides still differ in their cells
    gold, gate = (cell_counts(os.path.join(work, f"{side}_stat.json")) for side in ("gold", "gate"))
    if gold is not None and gold == gate:
        print(f"{ident}: gold and gate hold the same {sum(gold.values())} cells")
    elif gold is not None and gate is not None:
        diff = {k: gate.get(k, 0) - gold.get(k, 0) for k in sorted(set(gold) | set(gate))
                if gate.get(k, 0) != gold.get(k, 0)}
        print(f"{ident}: cells of gate minus gold: {diff}")
    found = re.search(r"Found (\d+) \$equiv cells", text)
    status = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if not (code == 0 and found and status and int(found.group(1)) > 0):
        print(f"{ident}: no equivalence status in the Yosys log (yosys exit {code})")
        return False
    print(f"{ident}: {found.group(1)} equivalence points, {status.group(1)} proved,"
          f" {status.group(2)} unproved (yosys exit {code})")
    if status.group(2) == "0":
        proved = "Equivalence successfully proven!" in text
    else:
        proved = equiv_induction(ident, work, merged)
    return proved and equiv_base(ident, work, points)


def miter_sat(ident, work, source, tag, sat_args, show):
    """Build a miter of the unproved equivalence points in source and run sat on it.

    The proved points are shared by both sides of the miter. Every register
    that the two sides still hold apart is given one value on both sides in the
    first step, so both copies start from one state. The inputs, the reset
    among them, are free in every step.
    """
    miter = os.path.join(work, f"{tag}_miter.il")
    flops = os.path.join(work, f"{tag}_flops.txt")
    script = os.path.join(work, f"{ident}_{tag}_miter.ys")
    with open(script, "w") as f:
        f.write(f"read_rtlil {source}\nequiv_miter -trigger miter equiv\nhierarchy -top miter\n"
                f"select -write {flops} miter/t:$*ff* %co:+[Q] miter/w:* %i\nwrite_rtlil -selected {miter}\n")
    code, _ = run_logged(["yosys", "-s", script], os.path.join(work, f"yosys_{tag}_miter.log"), ident,
                         r"^ERROR")
    if code != 0 or not os.path.exists(miter) or not os.path.exists(flops):
        print(f"{ident}: the {tag} miter was not built (yosys exit {code})")
        return None

    # A register held on one side only is shared, or is left free there, which can only fail the proof
    wires = {line.strip().split("/", 1)[1] for line in open(flops) if "/" in line}
    pairs = sorted(w[:-5] for w in wires if w.endswith("_gold") and w[:-5] + "_gate" in wires)
    lone = [w for w in wires if w.endswith(("_gold", "_gate")) and w[:-5] not in pairs]
    ties = "".join(f" -set-at 1 {rtlil_name(p + '_gate')} {rtlil_name(p + '_gold')}" for p in pairs)
    print(f"{ident}: the {tag} miter holds {len(pairs)} registers on both sides"
          f" and {len(lone)} on one side", flush=True)
    script = os.path.join(work, f"{ident}_{tag}.ys")
    with open(script, "w") as f:
        # Merge the logic that both sides compute alike from shared signals, which plain
        # SAT on two copies of one circuit cannot handle at this size. Two registers merge
        # only with one next value, so they stay equal from the first cycle on.
        f.write(f"read_rtlil {miter}\nhierarchy -top miter\nopt_merge -share_all\nopt_clean\n"
                f"sat -prove trigger 0 {sat_args}{ties} miter\n")
    code, text = run_logged(["yosys", "-s", script], os.path.join(work, f"yosys_{tag}.log"), ident, show)
    return code, text


def equiv_base(ident, work, source):
    """Check the first cycles from one state, which the proofs of single points leave out."""
    result = miter_sat(ident, work, source, "base", f"-seq {BASE_STEPS}",
                       r"^ERROR|SAT proof finished|QED|FAIL")
    proved = (result is not None and result[0] == 0
              and "SAT proof finished - no model found: SUCCESS!" in result[1])
    print(f"{ident}: the first {BASE_STEPS} cycles from one state"
          f" {'agree' if proved else 'were not shown to agree'}")
    return proved


def equiv_induction(ident, work, source):
    """Prove the points left by equiv_simple by temporal induction from one state."""
    result = miter_sat(ident, work, source, "induct", f"-tempinduct -seq 1 -maxsteps {INDUCT_STEPS}",
                       r"^ERROR|Base case for induction length \d+ proven|Induction step proven"
                       r"|model found|Reached maximum")
    proved = (result is not None and result[0] == 0 and "Induction step proven: SUCCESS!" in result[1]
              and "FAIL" not in result[1])
    print(f"{ident}: temporal induction {'proved' if proved else 'did not prove'} the unproved points")
    return proved


# Cycles from one state that the base check covers, as many as equiv_simple looks back
BASE_STEPS = 2

# Longest induction that sat tries on the miter of unproved points
INDUCT_STEPS = 8


def rtlil_name(name):
    """A wire name as a Yosys command takes it, with a backslash for public names."""
    return name if name.startswith("$") else "\\" + name


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    for d in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, d), os.path.join(work, d))


def run_tests_in(work, names, keep_objects=False):
    """Run the named tests in a copy of the tree; return the runner output."""
    pattern = "^(" + "|".join(re.escape(n) for n in names) + ")$"
    env = dict(os.environ)
    if keep_objects:
        env.pop("BPSW_SLIM_BUILDS", None)
    res = subprocess.run([sys.executable, "scripts/run_tests.py", "--filter", pattern,
                          "--jobs", "1", "--out", os.path.join(work, "sim")],
                         cwd=work, capture_output=True, text=True, env=env)
    return res.stdout + res.stderr


def run_base(bench, names, out):
    """Build a bench from the unchanged tree and check that its mutants' tests pass there."""
    work = os.path.join(out, f"base_{bench}")
    copy_tree(work)
    began = time.monotonic()
    # Keep the objects, which every mutant of the bench starts from
    text = run_tests_in(work, names, keep_objects=True)
    open(os.path.join(out, f"base_{bench}.log"), "w").write(text)
    for name in names:
        verdict = re.search(rf"^(PASS|FAIL|KNOWN) {re.escape(name)}: (.*)$", text, re.M)
        if not verdict or verdict.group(1) != "PASS":
            why = verdict.group(2) if verdict else "no result"
            return None, f"{name} does not pass without a mutant ({why})"
    mdir = os.path.join(work, "sim", bench)
    return mdir, f"bench {bench} built and {' '.join(names)} passed in {time.monotonic() - began:.0f} s"


def run_one(r, out, bench=None, base=None):
    """Apply one mutant to a copy of the tree and run its test; return (outcome, message).

    The outcome is killed, survived, timeout, or error for a row that cannot be
    judged: a line that no longer holds its old text, a missing test, a mutant
    that does not build or a runner failure. The copy starts from the objects of
    the unchanged bench, so that only the C++ files that the mutant changes are
    compiled again.
    """
    work = os.path.join(out, r["id"])
    copy_tree(work)
    if apply_row(r, work) is None:
        shutil.rmtree(work, ignore_errors=True)
        return "error", f"line {r['file']}:{r['line']} no longer holds its old text; follow it with sync"
    if base:
        shutil.copytree(base, os.path.join(work, "sim", bench), symlinks=True)
    began = time.monotonic()
    text = run_tests_in(work, [r["test"]])
    spent = f"after {time.monotonic() - began:.0f} s"

    # Keep the runner output and the logs, drop the copy and the build
    logs = os.path.join(out, f"{r['id']}.logs")
    shutil.rmtree(logs, ignore_errors=True)
    os.makedirs(logs)
    open(os.path.join(logs, "run_tests.log"), "w").write(text)
    for name in glob.glob(os.path.join(work, "sim", "*.log")):
        shutil.copy(name, logs)
    shutil.rmtree(work, ignore_errors=True)

    verdict = re.search(rf"^(PASS|FAIL|KNOWN) {re.escape(r['test'])}: (.*)$", text, re.M)
    if not verdict:
        last = text.strip().splitlines()[-1:] or ["no output"]
        return "error", f"no result for {r['test']} ({last[0]}), see {logs}"
    kind, why = verdict.groups()
    if kind == "PASS":
        return "survived", f"SURVIVED {spent}"
    if kind == "KNOWN":
        return "error", f"{r['test']} is a known failing test and cannot judge a mutant"
    if re.search(r"build \S+ failed", why):
        return "error", f"mutant does not build, which is no kill, see {logs}"
    if "time-out" in why:
        return "timeout", f"{why.split(', see ')[0]}, which is no kill, see {logs}"
    if "runner error" in why or "is not defined" in why:
        return "error", f"{why}, see {logs}"
    return "killed", f"killed {spent}: {re.sub(r' [(][0-9]+ s[)]$', '', why.split(', see ')[0])}"


def bench_weight(r, builds, tests):
    """Rough build cost of a row's bench: source bytes, doubled unless it is a two-port build."""
    test = next((t for t in tests if t[0] == r["test"]), None)
    if test is None or test[1] not in builds:
        return 0
    _, flist, params = builds[test[1]]

    def list_bytes(path):
        total = 0
        for source in flist_sources(os.path.join(ROOT, path)):
            if source.startswith("-f "):
                total += list_bytes(source[3:].strip())
            elif os.path.isfile(os.path.join(ROOT, source)):
                total += os.path.getsize(os.path.join(ROOT, source))
        return total

    try:
        size = list_bytes(flist)
    except OSError:
        return 0
    two_port = any(p.endswith("PORTS_PER_LEAF=2") for p in params)
    return size if two_port else 2 * size


MAX_WAIVED = 2


def verdict_of(r):
    """The result a row's note claims: equivalent, waived, or None for a plain row."""
    for claim in ("equivalent", "waived"):
        if r["note"].startswith(claim + ":"):
            return claim
    return None


def run(out, only_units, only_ids, jobs):
    rows = read_table()
    if not rows:
        sys.exit("no mutants in the table")
    missing = sorted(set(only_ids) - {r["id"] for r in rows})
    if missing:
        sys.exit(f"no such mutant in the table: {' '.join(missing)}")

    # Every selected row runs against its test, also those noted equivalent or waived
    todo = [r for r in rows if (not only_units or r["unit"] in only_units) and (not only_ids or r["id"] in only_ids)]
    if not todo:
        sys.exit("no mutants selected")
    known = known_issues()
    builds, tests = parse_lists()
    by_test = {t[0]: t[1] for t in tests}
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "survived": 0, "listed": 0, "failed": 0}

    def tally(r, outcome, msg):
        # A stale row, a missing test, a failing base or a build failure is never excused
        claim = verdict_of(r)
        if outcome == "killed" and claim:
            msg += f", but its note says {claim}"
            counts["failed"] += 1
        elif outcome == "killed":
            counts["killed"] += 1
        elif outcome == "survived" and claim == "equivalent" and equiv_settings(r["id"]) is None:
            msg += ", noted equivalent without a proof run in dv/formal/equiv/runs.txt"
            counts["failed"] += 1
        elif outcome == "survived" and claim:
            msg += f" ({claim})"
            counts[claim] += 1
        elif outcome in ("survived", "timeout"):
            counts["survived"] += 1
            if r["id"] in known:
                msg += f" (known issue: {known[r['id']]})"
                counts["listed"] += 1
            else:
                counts["failed"] += 1
        else:
            counts["failed"] += 1
        print(f"{r['id']} {r['unit']} {r['file']}:{r['line']} against {r['test']}: {msg}", flush=True)

    benches = {}
    for r in todo:
        bench = by_test.get(r["test"])
        if bench is None or bench not in builds:
            tally(r, "error", f"test {r['test']} or its build is not defined in any tests.txt")
            continue
        benches.setdefault(bench, []).append(r)

    # Build each bench once from the unchanged tree, the largest first, then run
    # its mutants from copies of those objects
    order = sorted(benches, key=lambda b: -bench_weight(benches[b][0], builds, tests))
    print(f"running {sum(len(v) for v in benches.values())} mutants on {len(benches)} benches,"
          f" {jobs} at a time", flush=True)
    with cf.ThreadPoolExecutor(jobs) as pool:
        pending = {}
        for bench in order:
            names = sorted({r["test"] for r in benches[bench]})
            pending[pool.submit(run_base, bench, names, out)] = ("base", bench)
        while pending:
            done, _ = cf.wait(pending, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                kind, item = pending.pop(fut)
                try:
                    result = fut.result()
                except Exception as error:  # A runner crash fails the rows
                    result = (None, f"runner error {error!r}") if kind == "base" else \
                        ("error", f"runner error {error!r}")
                if kind == "base":
                    mdir, msg = result
                    print(f"base {item}: {msg}", flush=True)
                    for r in benches[item]:
                        if mdir is None:
                            tally(r, "error", msg)
                        else:
                            pending[pool.submit(run_one, r, out, item, mdir)] = ("row", (r, item))
                else:
                    r, bench = item
                    tally(r, *result)
                    if not any(k == "row" and v[1] == bench for k, v in pending.values()):
                        shutil.rmtree(os.path.join(out, f"base_{bench}"), ignore_errors=True)

    # Hold the whole table to the waiver limit, whatever was selected
    waived = [r["id"] for r in rows if verdict_of(r) == "waived"]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows are waived ({' '.join(waived)}), more than {MAX_WAIVED}")
        counts["failed"] += 1
    print(f"mutants: {len(todo)} run, {counts['killed']} killed, {counts['equivalent']} equivalent,"
          f" {counts['waived']} waived, {counts['survived']} survived"
          f" ({counts['listed']} of them listed as known issues)")
    passed = counts["killed"] + counts["equivalent"] + counts["waived"]
    print(f"{passed} passed, {counts['failed']} failed")
    sys.exit(1 if counts["failed"] else 0)


def check():
    """Check every row against the tree without building: its line, its test, its fault and its note."""
    builds, tests = parse_lists()
    known = known_issues()
    by_test = {t[0]: t[1] for t in tests}
    rows = read_table()
    seen = set()
    good = bad = 0
    for r in rows:
        path = os.path.join(ROOT, r["file"])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        num = int(r["line"]) - 1 if r.get("line", "").isdigit() else -1
        problems = []
        if len(r) != len(HEADER) or any(r[h] == "" for h in HEADER[:-1]):
            problems.append("the row does not have all its fields")
        if r["id"] in seen:
            problems.append("its id is taken by an earlier row")
        seen.add(r["id"])
        if num < 0 or num >= len(lines) or lines[num].strip() != r["old"]:
            problems.append(f"{r['file']}:{r['line']} no longer holds its old text")
        if r["old"] == r["new"]:
            problems.append("old and new text are the same")
        if r["kind"] not in ("control", "data"):
            problems.append(f"kind {r['kind']} is neither control nor data")
        if by_test.get(r["test"]) not in builds:
            problems.append(f"test {r['test']} or its build is not defined")
        elif r["test"] in known:
            problems.append(f"test {r['test']} is a known failing test")
        if r["note"] and verdict_of(r) is None:
            problems.append("its note begins with neither equivalent: nor waived:")
        if verdict_of(r) == "equivalent" and equiv_settings(r["id"]) is None:
            problems.append("it is noted equivalent without a proof run in dv/formal/equiv/runs.txt")
        if problems:
            bad += 1
            print(f"{r['id']} FAIL: {'; '.join(problems)}")
        else:
            good += 1
            print(f"{r['id']} ok: {r['file']}:{r['line']} against {r['test']}")
    waived = [r["id"] for r in rows if verdict_of(r) == "waived"]
    if len(waived) > MAX_WAIVED:
        bad += 1
        print(f"FAIL: {len(waived)} rows are waived ({' '.join(waived)}), more than {MAX_WAIVED}")
    print(f"{good} passed, {bad} failed")
    sys.exit(1 if bad else 0)


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--total", type=int, default=0, help="draw until the table holds this many rows")
    d.add_argument("--test", action="append", default=[], help="unit=test, the test that must catch it")
    r = sub.add_parser("run")
    r.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--unit", action="append", default=[])
    r.add_argument("--id", action="append", default=[], help="run only this mutant (repeatable)")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    y = sub.add_parser("sync", help="follow the rows' lines from one revision to another")
    y.add_argument("--base", required=True, help="revision at which the table's line numbers hold")
    y.add_argument("--to", default="HEAD")
    sub.add_parser("check", help="check every row's line, test and fault without building")
    e = sub.add_parser("equiv", help="prove one mutant equivalent, as dv/formal/equiv/runs.txt sets")
    e.add_argument("id")
    e.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    e.add_argument("--engine", choices=("eqy", "yosys"), help="eqy partitions, or Yosys's equiv passes")
    e.add_argument("--top", help="module to compare, when it is not the one the mutated file holds")
    e.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                   help="parameter of the compared module (repeatable)")
    e.add_argument("--nomatch", action="append", default=[], metavar="SIGNAL",
                   help="also leave this signal unmatched, with the one the mutant assigns")
    e.add_argument("--blackbox", action="append", default=[], metavar="MODULE",
                   help="cut out every instance of this submodule on both sides (repeatable)")
    e.add_argument("--jobs", type=int, default=2)
    opts = ap.parse_args()
    if opts.cmd == "draw":
        draw(opts.count, opts.total, dict(t.split("=", 1) for t in opts.test))
    elif opts.cmd == "sync":
        sync(opts.base, opts.to)
    elif opts.cmd == "check":
        check()
    elif opts.cmd == "equiv":
        equiv(opts.id, opts.out, opts.engine, opts.top, opts.param, opts.nomatch, opts.jobs, opts.blackbox)
    else:
        run(os.path.abspath(opts.out), set(opts.unit), set(opts.id), opts.jobs)


if __name__ == "__main__":
    main()
