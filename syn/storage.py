#!/usr/bin/env python3
"""Storage count from the synthesized netlists."""

import argparse
import glob
import json
import os
import re
import subprocess
import sys

BUDGET_BITS = 5 * 1024 * 1024
ARRAY_MIN_BITS = 64
MACROS = ("fakeram7_64x256", "fakeregfile_64x64", "fakeregfile_32x46")
CLOCK_PERIOD_PS = 1667.0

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

# Rows of the storage table in the Architecture document (Pipelines and budgets).
# Each row lists the units that hold its arrays, with the kind of storage and a
# pattern on the array's hierarchical name. An array takes the first row that
# names its unit and matches, trying rows with a pattern before rows without.
EGRESS_CREDIT = r"(^|[._])ec[rg]"
STORAGE_TABLE = (
    ("Leaf buffer SRAM, 4 x 128 KiB", 4_194_304, (("bpsw_buf", "macro", None),)),
    ("Tx staging SRAM, 32 x 2 KiB", 524_288,
     (("bpsw_tx", "macro", None), ("bpsw_tx", "flops", r"(^|\.)u_stage\."))),
    ("Buffer unit links, nullify marks and free lists", 73_728, (("bpsw_buf", "flops", None),)),
    ("Fabric input buffers, 64 x 10 cells", 176_000,
     (("bpsw_leaf", "flops", r"(^|\.)u_inbuf\."), ("bpsw_spine", "flops", r"(^|\.)u_inbuf\."))),
    ("Tx per-TLP arrays, 32 x 1,024", 32_768, (("bpsw_tx", "flops", None),)),
    ("Egress credit: plsel balances and requests, tx pending requests", 12_000,
     (("bpsw_plsel", "flops", EGRESS_CREDIT), ("bpsw_tx", "flops", EGRESS_CREDIT))),
    ("Ordq descriptors, windows, read-port queues and P-ahead state, 32 x 4,700", 150_400,
     (("bpsw_ordq", "any", None),)),
    ("Plsel stream and flow tables, 4 x 10,240", 40_960, (("bpsw_plsel", "flops", None),)),
    ("Error logs and queues, configuration arrays", 12_000,
     (("bpsw_err", "any", None), ("bpsw_cfg", "any", None))),
    ("Other leaf and spine arrays", 16_000, (("bpsw_leaf", "flops", None), ("bpsw_spine", "flops", None))),
)
OUTSIDE_ROW = "Arrays outside the storage table"
ANONYMOUS = "flops with no name or source line"
ROWS_ISSUE = "synth_storage_rows"


def row_of(unit, kind, name):
    """Storage table row of one macro or flop array of a unit."""
    rules = [(label, rule) for label, _, rules in STORAGE_TABLE for rule in rules]
    rules.sort(key=lambda item: item[1][2] is None)
    for label, (rule_unit, rule_kind, pattern) in rules:
        if rule_unit != unit or rule_kind not in (kind, "any"):
            continue
        if pattern is None or re.search(pattern, name):
            return label
    return OUTSIDE_ROW


def macro_bits(name):
    rows, width = re.search(r"(\d+)x(\d+)$", name).groups()
    return int(rows) * int(width)


def sequential_cells(lib_dir):
    """Names of the flop and latch cells in the platform's sequential libraries."""
    names = set()
    for path in glob.glob(os.path.join(lib_dir, "asap7sc7p5t_SEQ_*_SS_nldm_*.lib")):
        current = None
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([^\s\")]+)", line)
                if match:
                    current = match.group(1)
                elif current and re.match(r"\s*(ff|latch)\s*\(", line):
                    names.add(current)
    if not names:
        raise SystemExit(f"storage: no sequential cells found in {lib_dir}")
    return names


def source_keys(src):
    """Source locations of a Yosys src attribute, each from its rtl/ folder on."""
    keys = set()
    for part in (src or "").split("|"):
        part = part.strip()
        if "rtl/" in part:
            keys.add("rtl/" + part.rsplit("rtl/", 1)[1].split("-")[0])
    return keys


def read_netlist(netlist, top, sequential):
    """Macro counts and flop instances under the top module, through every level, each flop
    with its instance path, the net on its D pin and its source locations."""
    modules = {}
    current = None
    instance = None
    src = None
    src_line = re.compile(r'^\s*\(\*.*\bsrc\s*=\s*"([^"]*)"')
    module_line = re.compile(r"^\s*module\s+(\S+)\s*\(")
    instance_line = re.compile(r"^\s*(\S+)\s+(\S+)\s*\($")
    d_pin = re.compile(r"^\s*\.D\((.*)\),?\s*$")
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
            match = src_line.match(line)
            if match:
                src = match.group(1)
                continue
            match = instance_line.match(line.rstrip())
            if current is not None and match:
                instance = [match.group(1).lstrip("\\"), match.group(2).lstrip("\\"), None, src]
                modules[current].append(instance)
                src = None
                continue
            match = d_pin.match(line)
            if instance is not None and match:
                instance[2] = match.group(1).strip()
    if top not in modules:
        raise SystemExit(f"storage: module {top} not found in {netlist}")

    macros = {name: 0 for name in MACROS}
    flops = []

    # Walk the hierarchy, naming flops by their instance path
    def visit(module, prefix):
        for kind, name, d_net, src in modules[module]:
            if kind in macros:
                macros[kind] += 1
            elif kind in sequential:
                flops.append((prefix + name, prefix + (d_net or ""), source_keys(src)))
            elif kind in modules:
                visit(kind, prefix + name + ".")

    visit(top, "")
    return macros, flops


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


def is_array(variable, types, entry_written):
    """True for an array by its type, or for a vector of one range whose bits or
    indexed slices are written one entry at a time, directly or through its _nxt twin."""
    if is_array_type(types.get(variable, "?")):
        return True
    twin = variable[:-2] + "_nxt" if variable.endswith("_r") else None
    return variable in entry_written or twin in entry_written


def tree_nodes(node):
    """Every object node of a syntax tree, depth first."""
    if isinstance(node, dict):
        yield node
        for value in node.values():
            yield from tree_nodes(value)
    elif isinstance(node, list):
        for value in node:
            yield from tree_nodes(value)


def symbol_address(node):
    """Address of the symbol that a syntax tree node names."""
    return int(str(node.get("symbol", "0")).split()[0])


def written_symbols(left):
    """Addresses of the variables that an assignment target writes, whole or in part."""
    kind = left.get("kind")
    if kind == "NamedValue":
        return [symbol_address(left)]
    if kind in ("ElementSelect", "RangeSelect", "MemberAccess"):
        return written_symbols(left.get("value", {}))
    if kind in ("Concatenation", "SimpleAssignmentPattern", "StructuredAssignmentPattern"):
        return [address for operand in left.get("operands", left.get("elements", []))
                for address in written_symbols(operand)]
    return []


def copied_register(expression, local_addresses):
    """Address of the variable that an expression reads as a whole, an element at a
    constant index or a field, or None for any other expression."""
    while expression.get("kind") in ("ElementSelect", "MemberAccess"):
        if expression["kind"] == "ElementSelect" and "constant" not in expression.get("selector", {}):
            return None
        expression = expression.get("value", {})
    if expression.get("kind") != "NamedValue":
        return None
    address = symbol_address(expression)
    return None if address in local_addresses else address


def local_copies(block, scope):
    """Locals declared at the top of a procedural block, as (local name, address of the
    variable it copies, or None). A local copies a variable when it has no initializer
    and is written exactly once, whole and outside any condition, from that variable,
    so its net after elaboration is the copied variable itself."""
    body = block.get("body", {})
    if body.get("kind") == "Block":
        body = body.get("body", {})
    statements = body.get("list", []) if body.get("kind") == "List" else [body]
    local_addresses = {}
    for statement in statements:
        if statement.get("kind") == "VariableDeclaration":
            address, _, name = str(statement.get("symbol", "")).partition(" ")
            local_addresses[int(address)] = name

    # Count every write of each local anywhere in the block
    writes = {}
    for node in tree_nodes(block):
        targets = []
        if node.get("kind") == "Assignment" and isinstance(node.get("left"), dict):
            targets = written_symbols(node["left"])
        elif node.get("kind") == "UnaryOp" and "crement" in str(node.get("op", "")):
            targets = written_symbols(node.get("operand", {}))
        for address in targets:
            writes[address] = writes.get(address, 0) + 1

    copies = {address: None for address in local_addresses}
    initialized = {member.get("addr") for member in scope.get("members", []) if "initializer" in member}
    for statement in statements:
        expression = statement.get("expr", {}) if statement.get("kind") == "ExpressionStatement" else {}
        left = expression.get("left", {})
        if expression.get("kind") != "Assignment" or left.get("kind") != "NamedValue":
            continue
        address = symbol_address(left)
        if address in copies and address not in initialized and writes.get(address) == 1 \
                and not expression.get("op"):
            copies[address] = copied_register(expression.get("right", {}), local_addresses)
    return [(local_addresses[address], register) for address, register in copies.items()]


def variable_types(ast):
    """Map hierarchical variable names, as Yosys spells them, to their declared types, and
    the locals of procedural blocks that copy a variable to the addresses they copy."""
    bodies = {}
    types = {}
    addresses = {}
    copies = {}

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
        return body

    def walk(members, prefix, body):
        blocks = {member.get("addr"): member for member in members or []
                  if member.get("kind") == "StatementBlock"}
        for member in members or []:
            kind = member.get("kind")
            name = member.get("name", "")
            if kind == "ProceduralBlock":
                # Yosys names an unnamed block $1, $2 and so on, which the key spells as $
                block = str(member.get("body", {}).get("block", "0")).split()[0]
                scope = blocks.get(int(block) if block.isdigit() else None, {})
                for local, register in local_copies(member, scope):
                    copies.setdefault(f"{prefix}{scope.get('name') or '$'}.{local}", []).append((prefix, register))
            elif kind == "Variable":
                types[prefix + name] = member.get("type", "")
                addresses.setdefault(member.get("addr"), []).append(prefix + name)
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

    index_bodies(ast)
    for member in ast.get("members", []):
        if member.get("kind") == "Instance":
            top = resolve(member.get("body"))
            walk(top.get("members"), "", top)

    # Name each copied variable as seen from the scope of its copy
    def seen_from(prefix, address):
        visible = [name for name in addresses.get(address, [])
                   if prefix.startswith(name[:max(name.rfind("."), -1) + 1])]
        return max(visible, key=len) if visible else None

    copy_of = {local: {seen_from(prefix, address) for prefix, address in sources}
               for local, sources in copies.items()}
    return types, addresses, copy_of


def entry_writes(ast, addresses):
    """Hierarchical names of the variables that some assignment writes through a bit
    select or an indexed part select (v[i], v[i*W +: W]), at a constant index or not."""
    written = set()

    def target(node, selected):
        kind = node.get("kind")
        if kind == "NamedValue":
            if selected:
                address = int(str(node.get("symbol", "0")).split()[0])
                written.update(addresses.get(address, []))
        elif kind == "ElementSelect":
            target(node.get("value", {}), True)
        elif kind == "RangeSelect":
            indexed = node.get("selectionKind", "Simple") != "Simple"
            target(node.get("value", {}), selected or indexed)
        elif kind == "MemberAccess":
            target(node.get("value", {}), selected)
        elif kind in ("Concatenation", "SimpleAssignmentPattern", "StructuredAssignmentPattern"):
            for operand in node.get("operands", node.get("elements", [])):
                target(operand, selected)

    for node in tree_nodes(ast):
        if node.get("kind") == "Assignment" and isinstance(node.get("left"), dict):
            target(node["left"], False)
    return written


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


def register_bits(design, types):
    """Map each public bit name of the elaborated design to the variable of the flop that drives it."""
    module = design["modules"][next(n for n, m in design["modules"].items() if m.get("attributes", {}).get("top"))]

    # Name each flop bit after its register, not the port or alias it drives
    public = {}
    ports = set(module.get("ports", {}))
    for net, info in sorted(module["netnames"].items(),
                            key=lambda item: (item[0] in ports, not item[0].endswith("_r"))):
        if info.get("hide_name"):
            continue
        for bit in info["bits"]:
            if isinstance(bit, int):
                public.setdefault(bit, net)
    driver = {}
    for cell in module["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            for bit in cell["connections"]["Q"]:
                if isinstance(bit, int) and bit in public:
                    driver[bit] = owner(public[bit], types)

    names = {}
    for net, info in module["netnames"].items():
        offset = int(info.get("offset", 0))
        upto = bool(info.get("upto", 0))
        width = len(info["bits"])
        for position, bit in enumerate(info["bits"]):
            if isinstance(bit, int) and driver.get(bit):
                index = offset + (width - 1 - position if upto else position)
                names[f"{net}[{index}]"] = driver[bit]
                if width == 1:
                    names[net] = driver[bit]
    memories = {owner(cell["parameters"].get("MEMID", name).lstrip("\\"), types)
                for name, cell in module["cells"].items() if cell["type"].startswith("$mem")}

    # Registers written at each source location, for flops that synthesis left unnamed
    by_source = {}
    for cell in module["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            for key in source_keys(cell.get("attributes", {}).get("src")):
                for bit in cell["connections"]["Q"]:
                    if isinstance(bit, int) and driver.get(bit):
                        by_source.setdefault(key, set()).add(driver[bit])
    return names, memories - {None}, by_source


def copied_variable(name, copy_of, sources, by_source):
    """Variable of a flop that synthesis named after a procedural local holding a copy of
    it, when the local copies exactly one variable and that variable has a register
    written at the flop's own source lines."""
    candidate = re.sub(r"(^|\.)\$\d+(?=\.)", r"\1$", name)
    while candidate and candidate not in copy_of:
        cut = max(candidate.rfind("."), candidate.rfind("["))
        if cut <= 0:
            return None
        candidate = candidate[:cut]
    # A local of the same name that copies nothing, or another variable, rules it out
    registers = copy_of.get(candidate, set())
    if len(registers) != 1 or None in registers:
        return None
    variable = next(iter(registers))
    written = set().union(*(by_source.get(key, set()) for key in sources))
    return variable if variable in written else None


def netlist_arrays(flops, names, types, by_source, entry_written, copy_of):
    """Netlist flop bits per declared variable; arrays over the limit apart from the rest."""
    bits = {}
    unmatched = []
    by_input = {}
    unnamed = []
    copied = {}
    for instance, d_net, sources in flops:
        # Registers are named after the Verilog register plus the cell kind (reg[3]$_DFF_P_)
        name = re.sub(r"\$_[A-Z0-9_]+_$", "", instance)
        variable = names.get(name) or owner(name, types)
        if variable is None:
            variable = copied_variable(name, copy_of, sources, by_source)
            if variable is not None:
                copied[variable] = copied.get(variable, 0) + 1
        if variable is None:
            unnamed.append((instance, d_net, sources))
            continue
        by_input.setdefault(d_net, variable)
        bits[variable] = bits.get(variable, 0) + 1

    # A flop that synthesis copied to split a load has the D net of its original, and
    # counts with it
    unplaced = []
    for instance, d_net, sources in unnamed:
        variable = by_input.get(d_net)
        if variable is None:
            unplaced.append((instance, sources))
            continue
        bits[variable] = bits.get(variable, 0) + 1

    # A flop left with no name is placed by its source location. It counts outside the
    # arrays only when no register written there could become an array over the limit
    # with it, and otherwise fails the count.
    groups = {}
    anonymous = [instance for instance, sources in unplaced if not sources]
    unplaced = [(instance, sources) for instance, sources in unplaced if sources]
    for instance, sources in unplaced:
        candidates = frozenset(set().union(*(by_source.get(key, set()) for key in sources)))
        groups.setdefault(candidates, []).append(instance)
    extra = {}
    for candidates, instances in groups.items():
        for variable in candidates:
            extra[variable] = extra.get(variable, 0) + len(instances)
    placed = {}
    for candidates, instances in groups.items():
        safe = bool(candidates) and all(
            not is_array(variable, types, entry_written)
            or bits.get(variable, 0) + extra[variable] <= ARRAY_MIN_BITS
            for variable in candidates)
        if safe:
            placed[f"unnamed flops of {' or '.join(sorted(candidates))}"] = (len(instances), "")
        else:
            unmatched.extend(instances)
    arrays, others = {}, {}
    for variable, count in bits.items():
        type_name = types.get(variable, "?")
        if count > ARRAY_MIN_BITS and is_array(variable, types, entry_written):
            arrays[variable] = (count, type_name)
        else:
            others[variable] = (count, type_name)
    others.update(placed)

    # A flop with neither a name nor a source line cannot be placed at all, so it
    # counts as array storage, which can only overstate the total
    if anonymous:
        arrays[ANONYMOUS] = (len(anonymous), "no name or source line")
    return arrays, others, unmatched, copied


def run_unit(args):
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    flist = os.path.join(root, "rtl", args.unit + ".f")
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    params = args.params.split()
    overrides = [f"-G{params[i]}={params[i + 1]}" for i in range(0, len(params), 2)]
    defines = ["-DSYNTHESIS", "-DBPSW_ASAP7"]
    blackboxes = [arg for macro in MACROS for arg in ("--blackboxed-module", macro)]
    if not os.path.exists(args.netlist):
        print(f"storage: {args.unit} FAILED, no netlist at {args.netlist}")
        return 1

    # Elaborate for declared types
    ast_file = os.path.join(args.work, "storage_ast.json")
    print(f"storage: {args.unit} elaborating types", flush=True)
    subprocess.run(
        ["slang", "-q", *defines, "--top", args.unit, "-f", flist, *overrides,
         "--ignore-unknown-modules", "--ast-json", ast_file],
        cwd=root, check=True)
    with open(ast_file) as handle:
        design = json.load(handle)["design"]
    types, addresses, copy_of = variable_types(design)
    entry_written = entry_writes(design, addresses)

    # Elaborate for the register behind each bit name that synthesis may keep
    rtl_file = os.path.join(args.work, "storage_rtl.json")
    print(f"storage: {args.unit} elaborating registers", flush=True)
    libs = "; ".join(f"read_liberty -lib {os.path.join(lib_dir, macro + '.lib')}" for macro in MACROS)
    script = (f"{libs}; read_slang {' '.join(defines)} --ignore-assertions {' '.join(blackboxes)} "
              f"--top {args.unit} -f {flist} {' '.join(overrides)}; "
              f"hierarchy -top {args.unit}; proc; opt_clean; memory_collect; opt_clean; "
              f"write_json {rtl_file}")
    subprocess.run(["yosys", "-q", "-p", script], cwd=root, check=True, env=dict(os.environ, TMPDIR="/tmp"))
    with open(rtl_file) as handle:
        names, memories, by_source = register_bits(json.load(handle), types)

    # Count macros and flops in the netlist
    print(f"storage: {args.unit} reading {os.path.basename(args.netlist)}", flush=True)
    macros, flops = read_netlist(args.netlist, args.unit, sequential_cells(lib_dir))
    arrays, others, unmatched, copied = netlist_arrays(flops, names, types, by_source, entry_written, copy_of)
    wide = {name: value for name, value in others.items()
            if value[0] > ARRAY_MIN_BITS and not name.startswith("unnamed flops of ")}
    stat = os.path.join(args.work, "reports", "asap7", args.unit, "base", "synth_stat.txt")
    result = {
        "unit": args.unit,
        "source": "netlist",
        "cells": cell_count(stat),
        "flop_bits": len(flops),
        "macros": macros,
        "macro_bits": sum(count * macro_bits(name) for name, count in macros.items()),
        "array_bits": sum(count for count, _ in arrays.values()),
        "arrays": {name: [count, type_name, row_of(args.unit, "flops", name)]
                   for name, (count, type_name) in sorted(arrays.items())},
        "other_flop_bits": sum(count for count, _ in others.values()),
        "single_entry_registers": {name: [count, type_name] for name, (count, type_name) in sorted(wide.items())},
        "copied_flop_bits": copied,
        "unmatched_flop_bits": len(unmatched),
    }
    with open(os.path.join(args.work, "storage.json"), "w") as handle:
        json.dump(result, handle, indent=1)

    print(f"storage: {args.unit} macros {macros}, {result['macro_bits']} bits")
    for name, (count, type_name) in sorted(arrays.items()):
        kind = "memory" if name in memories else "flops"
        print(f"  {count:8d}  {kind:6s}  {name}  ({type_name})")
    print(f"storage: {args.unit} flop arrays over {ARRAY_MIN_BITS} bits: {result['array_bits']} "
          f"of {len(flops)} flop bits")
    # Wide registers written whole are single entries and stay outside the count
    for name, (count, type_name) in sorted(wide.items()):
        print(f"  {count:8d}  single  {name}  ({type_name}, written whole, not counted)")
    for name, count in sorted(copied.items()):
        print(f"  {count:8d}  copied  {name} (named after a local that copies it)")
    for name, (count, _) in sorted(others.items()):
        if name.startswith("unnamed flops of "):
            print(f"  {count:8d}  placed  {name} (none can pass {ARRAY_MIN_BITS} bits with them)")
    if unmatched:
        for instance in unmatched[:20]:
            print(f"  no declared variable: {instance}")
        print(f"storage: {args.unit} FAILED, {len(unmatched)} flop bits have no declared variable")
        return 1
    return 0


def slack_of(report):
    """Worst setup slack, its path and the clock period of a timing report, or a reason it cannot be read."""
    if not os.path.exists(report):
        return None, "timing report missing"
    with open(report) as handle:
        text = handle.read()
    # The report holds one worst path per path group, and the worst of them is the one named
    paths = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)",
                       text, re.M | re.S)
    worst = min(paths, key=lambda path: float(path[2])) if paths else None
    start = end = None
    if worst:
        start, end = re.match(r"(.*)", worst[0]), re.match(r"(.*)", worst[1])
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


def known_issues(root):
    path = os.path.join(root, "dv", "known_issues.txt")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def run_summary(args):
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    works = [os.path.normpath(work) for work in args.work]
    rows = []
    problems = []
    results = {}
    for unit, count in INSTANCES.items():
        work = unit_folder(unit, works)
        status_file = os.path.join(work, "status")
        status = open(status_file).read().strip() if os.path.exists(status_file) else "not run"
        if status != "done":
            problems.append(f"{unit} {status}")

        # Storage from the unit's own netlist only
        result = None
        try:
            with open(os.path.join(work, "storage.json")) as handle:
                result = json.load(handle)
            if result.get("source") != "netlist":
                problems.append(f"{unit} storage not counted from its netlist")
                result = None
        except FileNotFoundError:
            problems.append(f"{unit} has no storage count")
        except (OSError, ValueError) as error:
            problems.append(f"{unit} storage count not parsed ({type(error).__name__})")
        if result is not None and status == "done":
            results[unit] = result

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
        bits = ""
        if unit in results:
            bits = f"{count * (results[unit]['macro_bits'] + results[unit]['array_bits']):,}"
        rows.append((unit, count, status, (results.get(unit) or {}).get("cells") or "", bits,
                     slack_text, path_text) + ((work,) if len(works) > 1 else ()))

    header = ("unit", "inst", "status", "cells", "storage bits", "WC slack ps", "worst path") + \
        (("results",) if len(works) > 1 else ())
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(value).ljust(widths[i]) for i, value in enumerate(row)).rstrip()
             for row in [header] + rows]

    # Sort every unit's macros and arrays into the table rows, times its instances
    figures = {label: {} for label, _, _ in STORAGE_TABLE}
    figures[OUTSIDE_ROW] = {}
    for unit, result in results.items():
        count = INSTANCES[unit]
        for macro, number in result["macros"].items():
            if number:
                label = row_of(unit, "macro", macro)
                figures[label][unit] = figures[label].get(unit, 0) + count * number * macro_bits(macro)
        for name, (bits, _, _) in result["arrays"].items():
            label = row_of(unit, "flops", name)
            figures[label][unit] = figures[label].get(unit, 0) + count * bits

    # Print each row with its units' figures beside its line
    lines.append("")
    over = []
    caps = {label: cap for label, cap, _ in STORAGE_TABLE}
    caps[OUTSIDE_ROW] = 0
    for label, cap in caps.items():
        value = sum(figures[label].values())
        if label == OUTSIDE_ROW and not value:
            continue
        verdict = "within" if value <= cap else "OVER"
        if value > cap:
            over.append(label)
        units = ", ".join(f"{unit[5:]} {bits:,}" for unit, bits in figures[label].items()) or "none counted"
        lines.append(f"{cap:11,}  {value:11,}  {verdict:6s}  {label} ({units})")
    missing = [unit for unit in INSTANCES if unit not in results]

    # Show the wide registers written whole, which the count leaves out
    single = {unit: INSTANCES[unit] * sum(bits for bits, _ in result.get("single_entry_registers", {}).values())
              for unit, result in results.items()}
    single = {unit: bits for unit, bits in single.items() if bits}
    if single:
        units = ", ".join(f"{unit[5:]} {bits:,}" for unit, bits in single.items())
        lines.append(f"{'':11s}  {sum(single.values()):11,}  {'not counted':6s}  "
                     f"Registers over {ARRAY_MIN_BITS} bits written whole ({units})")

    total = sum(sum(row.values()) for row in figures.values())
    if missing:
        verdict = f"INCOMPLETE, not counted: {' '.join(missing)}"
        problems.append(f"total storage incomplete without {' '.join(missing)}")
    elif total <= BUDGET_BITS:
        verdict = "within"
    else:
        verdict = "OVER"
        problems.append(f"total storage {total:,} bits over {BUDGET_BITS:,}")
    lines.append(f"total storage {total:,} bits against {BUDGET_BITS:,} (table plans "
                 f"{sum(caps.values()):,}): {verdict}")

    # A row over its line is a known issue; the total is the target
    if over:
        listed = ROWS_ISSUE in known_issues(root)
        lines.append(f"rows over their line: {len(over)}" +
                     (f" (known issue {ROWS_ISSUE})" if listed else ""))
        if not listed:
            problems.append(f"rows over their line and no known issue {ROWS_ISSUE}")
    for problem in problems:
        lines.append(f"FAIL: {problem}")

    # Each unit passes or fails on its own problems, and the total on the rest
    failed_units = {unit for unit in INSTANCES if any(problem.startswith(unit + " ") for problem in problems)}
    total_failed = len(problems) > sum(1 for problem in problems if problem.split()[0] in INSTANCES)
    failed = len(failed_units) + total_failed
    passed = len(INSTANCES) + 1 - failed
    lines.append(f"synth: {passed} passed, {failed} failed ({len(INSTANCES)} units and the storage total)")
    text = "\n".join(lines)
    print(text)
    os.makedirs(works[0], exist_ok=True)
    with open(os.path.join(works[0], "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    return 0 if not problems else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="mode", required=True)
    unit = sub.add_parser("unit")
    unit.add_argument("--unit", required=True)
    unit.add_argument("--params", default="")
    unit.add_argument("--netlist", required=True)
    unit.add_argument("--work", required=True)
    summary = sub.add_parser("summary")
    summary.add_argument("--work", required=True, action="append",
                         help="folder of unit results; when repeated, each unit is taken from the first that has it")
    args = parser.parse_args()
    return run_unit(args) if args.mode == "unit" else run_summary(args)


if __name__ == "__main__":
    sys.exit(main())
