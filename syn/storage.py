#!/usr/bin/env python3
"""Storage bits per unit and against the 5 Mbit budget."""

import argparse
import json
import os
import re
import subprocess
import sys

BUDGET_BITS = 5 * 1024 * 1024
ARRAY_MIN_BITS = 64
MACROS = ("fakeram7_64x256", "fakeregfile_64x64", "fakeregfile_32x46")

INSTANCES = {
    "bpsw_rx": 32,
    "bpsw_route": 4,
    "bpsw_buf": 4,
    "bpsw_ordq": 32,
    "bpsw_plsel": 4,
    "bpsw_leaf": 4,
    "bpsw_spine": 8,
    "bpsw_tx": 32,
    "bpsw_cfg": 1,
    "bpsw_err": 4,
}

# Copy of the storage table of the Architecture document (Storage): each row's
# planned bits over all instances and the units that hold its arrays. A unit
# without a row has a cap of zero. Units that share a row are checked together.
STORAGE_TABLE = (
    ("Leaf buffer SRAM, 4 x 128 KiB", 4_194_304, ("bpsw_buf",)),
    ("Buffer unit links, nullify marks and done bits", 73_728, ("bpsw_buf",)),
    ("Fabric input buffers, 64 x 10 cells", 172_000, ("bpsw_leaf", "bpsw_spine")),
    ("Other leaf and spine arrays", 16_000, ("bpsw_leaf", "bpsw_spine")),
    ("Tx staging SRAM, 32 x 2 KiB", 524_288, ("bpsw_tx",)),
    ("Tx front buffers and per-TLP arrays, 32 ports", 67_072, ("bpsw_tx",)),
    ("Ordq descriptors, scheduler arrays and read-port contexts", 121_856, ("bpsw_ordq",)),
    ("Plsel stream and flow tables, 4 units", 40_960, ("bpsw_plsel",)),
    ("Error logs and queues, configuration arrays", 12_000, ("bpsw_err", "bpsw_cfg")),
)
CLOCK_PERIOD_PS = 1667.0


def cap_groups():
    """Units checked together, each with the table rows they share and the summed cap."""
    groups = []
    for unit in INSTANCES:
        if any(unit in units for units, _, _ in groups):
            continue
        rows = [row for row in STORAGE_TABLE if unit in row[2]]
        units = tuple(sorted({u for row in rows for u in row[2]} | {unit}, key=list(INSTANCES).index))
        groups.append((units, [row[0] for row in rows], sum(row[1] for row in rows)))
    return groups


def macro_bits(name):
    rows, width = re.search(r"(\d+)x(\d+)$", name).groups()
    return int(rows) * int(width)


def count_macros(netlist, top):
    """Macro instances under the top module, through every level of a hierarchical netlist."""
    modules = {}
    current = None
    module_line = re.compile(r"^\s*module\s+(\S+)\s*\(")
    instance_line = re.compile(r"^\s*(\S+)\s+\S+\s*\($")
    with open(netlist) as handle:
        for line in handle:
            match = module_line.match(line)
            if match:
                current = match.group(1).lstrip("\\")
                modules[current] = []
                continue
            if line.strip().startswith("endmodule"):
                current = None
                continue
            match = instance_line.match(line.rstrip())
            if current is not None and match:
                modules[current].append(match.group(1).lstrip("\\"))
    if top not in modules:
        raise SystemExit(f"storage: module {top} not found in {netlist}")

    def count(module):
        counts = {name: 0 for name in MACROS}
        for kind in modules[module]:
            if kind in counts:
                counts[kind] += 1
            elif kind in modules:
                for name, value in count(kind).items():
                    counts[name] += value
        return counts

    return count(top)


def cell_count(stat_file):
    """Cells of the whole design, from the hierarchy total when the netlist keeps hierarchy."""
    with open(stat_file) as handle:
        text = handle.read()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    match = re.search(r"Number of cells:\s+(\d+)", text) or re.search(r"^\s*(\d+)(?:\s+\S+)?\s+cells\s*$", text, re.M)
    if not match:
        raise SystemExit(f"no cell count in {stat_file}")
    return int(match.group(1))


def is_array_type(type_name):
    """True for a variable with more than one entry: unpacked, or packed past one range."""
    type_name = re.sub(r"^\d+\s+", "", type_name or "")
    if "$[" in type_name:
        return True
    base = re.match(r"[^\[]*", type_name).group(0)
    ranges = re.findall(r"\[[^\]]*\]", type_name)
    if base.strip() in ("logic", "bit", "reg", "wire"):
        return len(ranges) >= 2
    return len(ranges) >= 1


def tree_nodes(node):
    """Every object node of a syntax tree, depth first."""
    if isinstance(node, dict):
        yield node
        for value in node.values():
            yield from tree_nodes(value)
    elif isinstance(node, list):
        for value in node:
            yield from tree_nodes(value)


def addressed_variables(body, constants=frozenset()):
    """Names of the body's variables that some expression selects by a run-time value."""
    signals = {}
    loop_variables = set()

    def declare(members):
        for member in members or []:
            kind = member.get("kind")
            if kind in ("Variable", "Net"):
                signals[member["addr"]] = member["name"]
            elif kind == "Port" and member.get("internalSymbol"):
                signals[symbol_addr(member["internalSymbol"])] = member["name"]
            elif kind in ("GenerateBlock", "GenerateBlockArray"):
                declare(member.get("members"))

    def symbol_addr(text):
        return int(str(text).split()[0])

    def named_values(node):
        return (item for item in tree_nodes(node) if item.get("kind") == "NamedValue")

    # Loop counters are the variables that loop steps update
    def find_loops(node):
        if isinstance(node, dict):
            if node.get("kind") == "Instance":
                return
            if node.get("kind") == "ForLoop":
                loop_variables.update(symbol_addr(value["symbol"]) for value in named_values(node.get("steps")))
            for value in node.values():
                find_loops(value)
        elif isinstance(node, list):
            for value in node:
                find_loops(value)

    def is_run_time(index):
        return any("constant" not in value and symbol_addr(value["symbol"]) not in loop_variables
                   and symbol_addr(value["symbol"]) not in constants
                   for value in named_values(index))

    def base_of(node):
        while node.get("kind") in ("ElementSelect", "RangeSelect", "MemberAccess"):
            node = node.get("value", {})
        return symbol_addr(node["symbol"]) if node.get("kind") == "NamedValue" else None

    addressed = set()

    # Name the constant that a decoder compares with a run-time value
    def decoder_keys(condition):
        keys = set()
        for node in tree_nodes(condition):
            if node.get("kind") == "BinaryOp" and node.get("op") == "Equality":
                sides = (node.get("left"), node.get("right"))
                for own, other in (sides, sides[::-1]):
                    values = list(named_values(own))
                    if values and not is_run_time(own) and is_run_time(other):
                        keys.update(symbol_addr(value["symbol"]) for value in values)
        return keys

    def selects_key(index, keys):
        return any(symbol_addr(value["symbol"]) in keys for value in named_values(index))

    # Mark variables that an assignment writes at a run-time index, directly or
    # through a decoder (a write to X[k] under a compare of a run-time value with k)
    def walk(node, written=False, keys=frozenset()):
        if isinstance(node, dict):
            kind = node.get("kind")
            if kind == "Instance":
                return
            if kind == "Conditional":
                inner = set(keys)
                for condition in node.get("conditions") or []:
                    inner |= decoder_keys(condition)
                walk(node.get("conditions"), False, keys)
                walk(node.get("ifTrue"), False, frozenset(inner))
                walk(node.get("ifFalse"), False, keys)
                return
            if kind == "Assignment":
                walk(node.get("left"), True, keys)
                walk(node.get("right"), False, keys)
                return
            if kind in ("ElementSelect", "RangeSelect"):
                if kind == "ElementSelect":
                    index = node.get("selector")
                elif "Indexed" in str(node.get("selectionKind", "")):
                    index = node.get("left")
                else:
                    index = None
                if written and index is not None and (is_run_time(index) or selects_key(index, keys)):
                    base = base_of(node)
                    if base in signals:
                        addressed.add(signals[base])
                walk(node.get("value"), written, keys)
                for key in ("selector", "left", "right"):
                    walk(node.get(key), False, keys)
                return
            if kind == "MemberAccess":
                # A decoder that sets one field of an entry marks a pipeline, not a memory
                walk(node.get("value"), written, frozenset())
                return
            keep = written and kind in ("Concatenation", "Streaming", "SimpleAssignmentPattern")
            for value in node.values():
                walk(value, keep, keys)
        elif isinstance(node, list):
            for value in node:
                walk(value, written, keys)

    declare(body.get("members"))
    find_loops(body.get("members"))
    walk(body.get("members"))

    # A register takes the addressing of its next-state variable
    addressed.update(name[: -len("_nxt")] + "_r" for name in list(addressed) if name.endswith("_nxt"))
    return addressed


def variable_types(ast):
    """Map hierarchical variable names, as Yosys spells them, to type and addressing."""
    bodies = {}
    addressed = {}
    types = {}

    def index_bodies(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "members" in node:
                bodies[node.get("addr")] = node
            for value in node.values():
                index_bodies(value)
        elif isinstance(node, list):
            for value in node:
                index_bodies(value)

    def resolve(body):
        # Repeated instances refer to the first body by its address
        if isinstance(body, str):
            body = bodies.get(int(body.split()[0]))
        elif isinstance(body, dict) and "members" not in body:
            body = bodies.get(body.get("addr"))
        if body is not None and body["addr"] not in addressed:
            addressed[body["addr"]] = addressed_variables(body, constants)
        return body

    def walk(members, prefix, body):
        for member in members or []:
            kind = member.get("kind")
            name = member.get("name", "")
            if kind == "Variable":
                types[prefix + name] = (member.get("type", ""), name in addressed[body["addr"]])
            elif kind == "Instance":
                inner = resolve(member.get("body"))
                if inner:
                    walk(inner.get("members"), prefix + name + ".", inner)
            elif kind == "GenerateBlockArray":
                # Name each block by its genvar value, as Yosys does
                genvar = str(member.get("loopVariable", "")).split()[-1:]
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = next((item.get("value") for item in block.get("members", [])
                                  if item.get("kind") == "Parameter" and [item.get("name")] == genvar),
                                 block.get("constructIndex"))
                    walk(block.get("members"), f"{prefix}{name}[{index}].", body)
            elif kind == "GenerateBlock":
                if member.get("isUninstantiated"):
                    continue
                walk(member.get("members"), prefix + (name + "." if name else ""), body)

    # Parameters and enumeration values anywhere are constants
    constants = {node["addr"] for node in tree_nodes(ast)
                 if node.get("kind") in ("Parameter", "EnumValue") and "addr" in node}
    index_bodies(ast)
    for member in ast.get("members", []):
        if member.get("kind") == "Instance":
            top = resolve(member.get("body"))
            walk(top.get("members"), "", top)
    return types


def declared_entries(type_name):
    """Entries of the unpacked dimensions of a declared type, or None."""
    if "$[" not in type_name:
        return None
    entries = 1
    for first, last in re.findall(r"\[(\d+):(\d+)\]", type_name.split("$", 1)[1]):
        entries *= abs(int(first) - int(last)) + 1
    return entries


def owner(name, types):
    """Longest declared variable that a Yosys signal name starts with."""
    name = re.sub(r"^\$[a-z_]+\$", "", name)
    candidate = name
    while candidate:
        if candidate in types:
            return candidate
        cut = max(candidate.rfind("."), candidate.rfind("["))
        if cut <= 0:
            break
        candidate = candidate[:cut]
    return None


def flop_arrays(design, types):
    """Bits per array variable held in flops or in inferred memories."""
    module = design["modules"][next(n for n, m in design["modules"].items() if m.get("attributes", {}).get("top"))]
    # Name each flop bit after its register, not the port it drives
    public = {}
    ports = set(module.get("ports", {}))
    for net, info in sorted(module["netnames"].items(), key=lambda item: item[0] in ports):
        if info.get("hide_name"):
            continue
        for bit in info["bits"]:
            if isinstance(bit, int):
                public.setdefault(bit, net)

    bits = {}
    unmatched = 0
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind.startswith("$mem"):
            # A memory without write ports is a constant table
            if int(cell["parameters"].get("WR_PORTS", "1"), 2) == 0:
                continue
            variable = owner(cell["parameters"].get("MEMID", cell_name).lstrip("\\"), types) or cell_name
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            # Yosys may round the row count up to a power of two; count declared rows only
            declared = declared_entries(types.get(variable, ("", False))[0])
            if declared:
                size = min(size, declared)
            bits.setdefault(variable, [0, "memory"])[0] += width * size
        elif "dff" in kind or "dlatch" in kind:
            for bit in cell["connections"]["Q"]:
                net = public.get(bit)
                variable = owner(net, types) if net else None
                if variable is None:
                    unmatched += 1
                    continue
                bits.setdefault(variable, [0, "flops"])[0] += 1

    # Count memories and registers written at a run-time index; list other arrays apart
    arrays = {}
    pipelines = {}
    for variable, (count, kind) in bits.items():
        if count <= ARRAY_MIN_BITS:
            continue
        type_name, addressed = types.get(variable, ("?", False))
        if kind == "memory" or addressed:
            arrays[variable] = (count, kind, type_name)
        elif is_array_type(type_name):
            pipelines[variable] = (count, kind, type_name)
    return arrays, pipelines, unmatched


def run_unit(args):
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    flist = os.path.join(root, "rtl", args.unit + ".f")
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    params = args.params.split()
    overrides = [f"-G{params[i]}={params[i + 1]}" for i in range(0, len(params), 2)]
    defines = ["-DSYNTHESIS", "-DBPSW_ASAP7"]
    blackboxes = [arg for macro in MACROS for arg in ("--blackboxed-module", macro)]

    # Elaborate for declared types
    ast_file = os.path.join(args.work, "storage_ast.json")
    print(f"storage: {args.unit} elaborating types", flush=True)
    subprocess.run(
        ["slang", "-q", *defines, "--top", args.unit, "-f", flist, *overrides,
         "--ignore-unknown-modules", "--ast-json", ast_file],
        cwd=root, check=True)
    with open(ast_file) as handle:
        types = variable_types(json.load(handle)["design"])

    # Elaborate for registers and memories
    rtl_file = os.path.join(args.work, "storage_rtl.json")
    print(f"storage: {args.unit} elaborating registers", flush=True)
    libs = "; ".join(f"read_liberty -lib {os.path.join(lib_dir, macro + '.lib')}" for macro in MACROS)
    script = (f"{libs}; read_slang {' '.join(defines)} --ignore-assertions {' '.join(blackboxes)} "
              f"--top {args.unit} -f {flist} {' '.join(overrides)}; "
              f"hierarchy -top {args.unit}; proc; opt_clean; memory_collect; opt_clean; "
              f"write_json {rtl_file}")
    subprocess.run(["yosys", "-q", "-p", script], cwd=root, check=True, env=dict(os.environ, TMPDIR="/tmp"))
    with open(rtl_file) as handle:
        design = json.load(handle)
    arrays, pipelines, unmatched = flop_arrays(design, types)

    # Count macros in the elaborated design and check them against the netlist
    top = next(m for m in design["modules"].values() if m.get("attributes", {}).get("top"))
    macros = {name: sum(1 for cell in top["cells"].values() if cell["type"] == name) for name in MACROS}
    cells = None
    if args.netlist:
        netlist_macros = count_macros(args.netlist, args.unit)
        if netlist_macros != macros:
            raise SystemExit(f"storage: macros differ, elaborated {macros}, netlist {netlist_macros}")
        stat = os.path.join(args.work, "reports", "asap7", args.unit, "base", "synth_stat.txt")
        cells = cell_count(stat)
    result = {
        "unit": args.unit,
        "source": "netlist" if args.netlist else "elaboration",
        "cells": cells,
        "macros": macros,
        "macro_bits": sum(count * macro_bits(name) for name, count in macros.items()),
        "array_bits": sum(count for count, _, _ in arrays.values()),
        "memory_bits": sum(count for count, kind, _ in arrays.values() if kind == "memory"),
        "arrays": {name: list(value) for name, value in sorted(arrays.items())},
        "pipeline_bits": sum(count for count, _, _ in pipelines.values()),
        "pipelines": {name: list(value) for name, value in sorted(pipelines.items())},
        "unmatched_flop_bits": unmatched,
    }
    with open(os.path.join(args.work, "storage.json"), "w") as handle:
        json.dump(result, handle, indent=1)

    print(f"storage: {args.unit} macros {macros}, {result['macro_bits']} bits")
    for name, (count, kind, type_name) in sorted(arrays.items()):
        print(f"  {count:8d}  {kind:6s}  {name}  ({type_name})")
    print(f"storage: {args.unit} flop arrays over {ARRAY_MIN_BITS} bits: {result['array_bits']}")
    for name, (count, kind, type_name) in sorted(pipelines.items()):
        print(f"  {count:8d}  fixed   {name}  ({type_name})")
    print(f"storage: {args.unit} multi-entry registers with fixed indices only, not counted: "
          f"{result['pipeline_bits']}")
    if unmatched:
        print(f"storage: {args.unit} FAILED, {unmatched} flop bits have no declared variable")
        return 1
    return 0


def slack_of(report):
    """Worst setup slack, its path and the clock period of a timing report, or a reason it cannot be read."""
    if not os.path.exists(report):
        return None, "timing report missing"
    with open(report) as handle:
        text = handle.read()
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    wns = re.search(r"^wns (-?[\d.]+)\s*$", text, re.M)
    period = re.search(r"^\s*([\d.]+)\s+([\d.]+)\s+clock core_clock \(rise edge\)\s*$", text, re.M)
    edges = [float(m.group(1)) for m in re.finditer(
        r"^\s*([\d.]+)\s+[\d.]+\s+clock core_clock \(rise edge\)\s*$", text, re.M)]
    if not (start and end and wns and period):
        return None, "timing report not parsed"
    if max(edges) != CLOCK_PERIOD_PS:
        return None, f"timed at a {max(edges)} ps clock, not {CLOCK_PERIOD_PS:.0f} ps"
    return (start.group(1), end.group(1), float(wns.group(1))), ""


def unit_folder(unit, works):
    """First of the work folders that holds a run of the unit."""
    for work in works:
        if os.path.isdir(os.path.join(work, unit)):
            return os.path.join(work, unit)
    return os.path.join(works[0], unit)


def run_summary(args):
    works = [os.path.normpath(work) for work in args.work]
    rows = []
    counted = {}
    problems = []
    other_total = 0
    caps = {unit: group for group in cap_groups() for unit in group[0]}
    for unit, count in INSTANCES.items():
        work = unit_folder(unit, works)
        status_file = os.path.join(work, "status")
        status = open(status_file).read().strip() if os.path.exists(status_file) else "not run"
        units, _, cap = caps[unit]
        cap_text = f"{cap:,}" if len(units) == 1 else f"{cap:,} with {'+'.join(u[5:] for u in units if u != unit)}"
        if status != "done":
            problems.append(f"{unit} {status}")

        # Storage from the netlist, or from elaboration when synthesis failed
        result = None
        storage_file = os.path.join(work, "storage.json")
        try:
            with open(storage_file) as handle:
                result = json.load(handle)
            bits = count * (result["macro_bits"] + result["array_bits"])
            other = count * result["pipeline_bits"]
        except FileNotFoundError:
            if status != "not run":
                problems.append(f"{unit} has no storage count")
            result = None
        except (OSError, ValueError, KeyError, TypeError) as error:
            problems.append(f"{unit} storage count not parsed ({type(error).__name__})")
            result = None
        if result is not None:
            counted[unit] = bits
            other_total += other

        # Worst setup slack of the synthesized netlist
        slack_text, path_text = "", ""
        if status == "done":
            timing, why = slack_of(os.path.join(work, "timing.rpt"))
            if timing is None:
                problems.append(f"{unit} {why}")
            else:
                slack_text = f"{timing[2]:.1f}"
                path_text = f"{timing[0]} -> {timing[1]}"
                if timing[2] < 0:
                    problems.append(f"{unit} setup slack {timing[2]:.1f} ps")
        source = ""
        if result is not None:
            source = "netlist" if result.get("source") == "netlist" else "elaboration"
        margin = f"{cap - counted[unit]:,}" if unit in counted and len(units) == 1 else ""
        rows.append((unit, count, status, (result or {}).get("cells") or "",
                     f"{counted[unit]:,}" if unit in counted else "", source, cap_text, margin,
                     slack_text, path_text) + ((work,) if len(works) > 1 else ()))

    header = ("unit", "inst", "status", "cells", "storage bits", "counted from", "cap", "margin",
              "WC slack ps", "worst path") + (("results",) if len(works) > 1 else ())
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(value).ljust(widths[i]) for i, value in enumerate(row)).rstrip()
             for row in [header] + rows]

    # Check every cap, shared rows once for the units that share them
    lines.append("")
    lines.append(f"{'units':16s}  {'cap':>11s}  {'counted':>11s}  {'margin':>11s}  verdict")
    for units, names, cap in cap_groups():
        missing = [unit for unit in units if unit not in counted]
        value = sum(counted.get(unit, 0) for unit in units)
        if missing:
            verdict = "INCOMPLETE"
        elif value <= cap:
            verdict = "within"
        else:
            verdict = "OVER"
            problems.append(f"{'+'.join(units)} over the storage table's {cap:,} bits by {value - cap:,}")
        label = " + ".join(names) if names else "no row in the storage table"
        margin = "" if missing else f"{cap - value:,}"
        lines.append(f"{'+'.join(u[5:] for u in units):16s}  {cap:11,}  {value:11,}  {margin:>11s}"
                     f"  {verdict} ({label})")

    total = sum(counted.values())
    verdict = "within" if total <= BUDGET_BITS else "OVER"
    if total > BUDGET_BITS:
        problems.append(f"total storage {total:,} bits over {BUDGET_BITS:,}")
    if len(counted) < len(INSTANCES):
        verdict = "INCOMPLETE, not every unit counted"
    lines.append(f"total storage {total:,} bits against {BUDGET_BITS:,} (table plans "
                 f"{sum(row[1] for row in STORAGE_TABLE):,}): {verdict}")
    lines.append(f"multi-entry registers with fixed indices, not counted: {other_total:,} bits")
    for problem in problems:
        lines.append(f"FAIL: {problem}")
    lines.append("synth: " + ("pass" if not problems else f"{len(problems)} problems"))
    lines.append(f"{0 if problems else 1} passed, {1 if problems else 0} failed")
    text = "\n".join(lines)
    print(text)
    with open(os.path.join(works[0], "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    return 0 if not problems else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="mode", required=True)
    unit = sub.add_parser("unit")
    unit.add_argument("--unit", required=True)
    unit.add_argument("--params", default="")
    unit.add_argument("--netlist", default="")
    unit.add_argument("--work", required=True)
    summary = sub.add_parser("summary")
    summary.add_argument("--work", required=True, action="append",
                         help="folder of unit results; when repeated, each unit is taken from the first that has it")
    args = parser.parse_args()
    return run_unit(args) if args.mode == "unit" else run_summary(args)


if __name__ == "__main__":
    sys.exit(main())
