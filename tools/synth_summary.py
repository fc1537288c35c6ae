#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO = "fakeram7_2048x39"
MACROS_EXPECTED = 20
ALU_MODULE = "kt_feature_alu"
MUL_MODULE = "kt_mul"
MUL_PORT = "product_o"
PRODUCTS_EXPECTED = 2
PRODUCT_WIDTH = 16
WIDE_FANOUT = 16


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def need(pattern, text, what, flags=0):
    match = re.search(pattern, text, flags)
    if not match:
        raise Missing(f"no {what} found")
    return match


def short(pin):
    """Register or port name without its cell tag and pin."""
    pin = re.sub(r"\$_[A-Za-z0-9_]+/[A-Z]+$", "", pin)
    return pin


def unit_of(name):
    return re.split(r"[./]", name, 1)[0] if name.startswith("u_") else "(ports)"


# ---------------------------------------------------------------------------
# CELL USAGE
# ---------------------------------------------------------------------------
def cell_usage(text):
    """Per module: own cells, own area, cell counts by type and submodules."""
    modules = {}
    parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
    for name, body in zip(parts[1::2], parts[2::2]):
        if name == "design hierarchy":
            continue
        total = need(r"^\s*(\d+)\s+([\d.]+) cells$", body, f"cell total of {name}", re.M)
        types = {}
        for count, area, cell in re.findall(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$", body, re.M):
            types[cell] = (int(count), float(area))
        subs = {m: int(c) for c, m in re.findall(r"^\s*(\d+)\s+-\s+(\S+)$", body, re.M)
                if m not in ("ports", "port", "submodules")}
        modules[name] = {
            "cells": int(total.group(1)),
            "area": float(total.group(2)),
            "types": types,
            "subs": subs,
        }
    if not modules:
        raise Missing("no module in the cell usage")
    return modules


def flops_of(types):
    return sum(count for cell, (count, _) in types.items() if cell.startswith("DFF"))


def latches_of(types):
    return sum(count for cell, (count, _) in types.items() if cell.startswith(("DHL", "DLL")))


def rollup(modules, name, memo):
    if name in memo:
        return memo[name]
    own = modules[name]
    total = {
        "cells": own["cells"],
        "area": own["area"],
        "flops": flops_of(own["types"]),
        "macros": own["types"].get(MACRO, (0, 0.0))[0],
        "macro_area": own["types"].get(MACRO, (0, 0.0))[1],
    }
    for sub, count in own["subs"].items():
        if sub not in modules:
            raise Missing(f"submodule {sub} of {name} has no cell usage")
        below = rollup(modules, sub, memo)
        for key in total:
            total[key] += count * below[key]
    memo[name] = total
    return total


def top_instances(netlist, modules, top):
    """Instance name of each module that the top places."""
    body = need(rf"^module {re.escape(top)}\(.*?^endmodule", netlist, f"module {top}",
                re.M | re.S).group(0)
    found = {}
    for module, instance in re.findall(r"^\s+(\S+)\s+(\\?\S+)\s*\($", body, re.M):
        if module in modules:
            found[instance.lstrip("\\")] = module
    return found


# ---------------------------------------------------------------------------
# PATHS
# ---------------------------------------------------------------------------
def paths_of(text):
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.M):
        head = re.match(r"Endpoint (\S+), slack (\S+)\nStartpoint (\S+),", block)
        if not head:
            continue
        rows = re.findall(
            r"^\s+([-\d.]+)\s+([-\d.]+)\s+[v^]\s+(\d+)\s+[-\d.]+\s+[-\d.]+\s+\S+ -> \S+ \((\S+)\)",
            block, re.M)
        cells = [cell for _, _, _, cell in rows]
        paths.append({
            "end": head.group(1),
            "slack": float(head.group(2)),
            "start": head.group(3),
            "cells": len(cells) - 1,  # the launching register is not logic
            "adders": sum(1 for cell in cells if cell.startswith(("FA", "HA", "MAJ"))),
            "wide": sum(float(delay) for delay, _, fanout, _ in rows if int(fanout) > WIDE_FANOUT),
        })
    return paths


# ---------------------------------------------------------------------------
# PRODUCTS IN THE WORD-LEVEL REFERENCE
# ---------------------------------------------------------------------------
def products_of(reference):
    design = json.loads(reference)
    products = []
    for module in design["modules"].values():
        names = defaultdict(list)
        for net, info in module.get("netnames", {}).items():
            for index, bit in enumerate(info["bits"]):
                if isinstance(bit, int):
                    names[bit].append(net)
        for cell in module["cells"].values():
            if cell["type"] != "$mul":
                continue
            pins = cell["connections"]
            if all(isinstance(bit, str) for bit in pins["A"]) or \
               all(isinstance(bit, str) for bit in pins["B"]):
                continue  # a constant factor is a shift-add, not a multiplier
            scopes = defaultdict(int)
            for bit in pins["A"] + pins["B"] + pins["Y"]:
                for net in names.get(bit, []) if isinstance(bit, int) else []:
                    if "." in net:
                        scopes[net.rsplit(".", 1)[0]] += 1
            scope = max(scopes, key=lambda s: (s.count("."), scopes[s])) if scopes else "(top)"
            products.append({
                "scope": scope,
                "a": len(pins["A"]),
                "b": len(pins["B"]),
                "y": len(pins["Y"]),
            })
    return products


def multipliers_of(reference, findings):
    """Instances of the shared multiplier in the flat reference.

    The reference keeps the product port of each instance under its path,
    and no other module has a port of that name. An instance without the
    module, or the module without an instance, is a report we cannot read.
    """
    used = re.search(rf"^module {MUL_MODULE}$", findings, re.M) is not None
    found = []
    for module in json.loads(reference)["modules"].values():
        for net, info in module.get("netnames", {}).items():
            match = re.fullmatch(rf"(.+)\.{MUL_PORT}", net)
            if match:
                path = match.group(1)
                found.append({"scope": path.rsplit(".", 1)[0] if "." in path else "(top)",
                              "instance": path, "y": len(info["bits"])})
    if used and not found:
        raise Missing(f"{MUL_MODULE} is in the design, but no {MUL_PORT} net of it is in the "
                      f"reference")
    if found and not used:
        raise Missing(f"{MUL_PORT} nets in the reference, but no module {MUL_MODULE} in the findings")
    return sorted(found, key=lambda m: m["instance"])


# ---------------------------------------------------------------------------
# POLICER ENGINE
# ---------------------------------------------------------------------------
ENGINE_TOP = "kt_pol_top"
ENGINE_MACROS_EXPECTED = 24
ENGINE_PRODUCTS_EXPECTED = 1

# Every line of these reports must take one of these forms, so a report that
# changes shape stops the summary instead of dropping figures.
REPORT_LINES = {
    "results.txt": [
        r"# .*",
        r"(cells|registers) \d+",
        r"(area|worst slack|total negative slack) -?[\d.]+",
        r"slacks are by ideal clocks .*",
        r"cpu [\d.]+ s",
        r"peak memory \d+ MB",
    ],
    "cells.txt": [
        r"=== .+ ===",
        r"\s*\d+\s+-\s+(ports|port bits|submodules)",
        r"\s*\d+\s+-\s+\S+",
        r"\s*\d+\s+[\d.]+\s+\S+",
        r"\s*Chip area for (top )?module '\S+': [\d.]+",
        r"\s*of which used for sequential elements: [\d.]+ \([\d.]+%\)",
    ],
    "failing.txt": [
        r"Endpoint \S+, slack -[\d.]+, from \S+",
        r"no path is found",
    ],
    "unit_slack.txt": [
        r"Unit \S+",
        r"Endpoint \S+, slack -?[\d.]+, from \S+",
    ],
    "group_paths.txt": [
        r"Endpoint \S+, slack -[\d.]+",
        r"Startpoint \S+, (rising|falling) edge of \S+",
        r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net",
        r"\s+[-\d.]+\s+[-\d.]+\s+(input|output) delay( and latency)?",
        r"\s+[-\d.]+\s+[-\d.]+ [v^]\s+\d+\s+[-\d.]+\s+[-\d.]+\s+\S+( -> \S+)? \(\S+\) \S+",
        r"\s+[-\d.]+\s+arrival at \S+ \(\S+\)",
        r"\s+[-\d.]+\s+required",
        r"\s+-[\d.]+\s+slack \(violated\)",
        r"no path is found",
    ],
}


def read_strict(path):
    """A report whose every line has a known form."""
    text = read(path)
    forms = [re.compile(form) for form in REPORT_LINES[path.name]]
    for number, line in enumerate(text.splitlines(), 1):
        if line.strip() and not any(form.fullmatch(line) for form in forms):
            raise Missing(f"unparsed line {number} of {path}: {line.strip()!r}")
    return text


def engine_figures(out):
    """Figures of the engine's flat build and its units build."""
    log = read(out / "synth.log")
    note = need(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log,
                f"FLOW-040 note in {out / 'synth.log'}")
    results = read_strict(out / "results.txt")
    figures = {
        "estimate": int(note.group(6)) * (1 if note.group(5) == "met with" else -1),
        "wns": float(need(r"^worst slack (\S+)$", results, "worst slack of the engine",
                          re.M).group(1)),
        "cells": int(need(r"^cells (\d+)$", results, "cell count of the engine", re.M).group(1)),
        "registers": int(need(r"^registers (\d+)$", results, "register count of the engine",
                              re.M).group(1)),
        "area": float(need(r"^area (\S+)$", results, "area of the engine", re.M).group(1)),
    }

    # Cells
    flat = cell_usage(read_strict(out / "cells.txt"))
    if ENGINE_TOP not in flat:
        raise Missing(f"no cell usage of {ENGINE_TOP}")
    types = flat[ENGINE_TOP]["types"]
    figures["macros"], figures["macro_area"] = types.get(MACRO, (0, 0.0))
    figures["flops"] = flops_of(types)
    figures["latches"] = latches_of(types)
    if flat[ENGINE_TOP]["cells"] != figures["cells"]:
        raise Missing("cell counts of the engine's results.txt and cells.txt disagree")
    if figures["flops"] + figures["latches"] != figures["registers"]:
        raise Missing("flops and latches of the engine do not add up to its registers")

    # Products: operators and instances of the shared multiplier
    reference = read(out / "reference.json")
    figures["products"] = products_of(reference)
    figures["mul_instances"] = multipliers_of(reference, read(out / "reference.found"))
    figures["planned"] = re.findall(r"product (\d+) x (\d+)", read(out / "estimate.txt"))

    # Timing
    figures["failing"] = [
        (m.group(1), float(m.group(2)), m.group(3))
        for m in re.finditer(r"^Endpoint (\S+), slack (\S+), from (\S+)$",
                             read_strict(out / "failing.txt"), re.M)
    ]
    group_paths = read_strict(out / "group_paths.txt")
    figures["paths"] = paths_of(group_paths)
    if len(figures["paths"]) != len(re.findall(r"^Endpoint ", group_paths, re.M)):
        raise Missing("a path of the engine's group_paths.txt has no start point")
    if any(path["cells"] < 1 for path in figures["paths"]):
        raise Missing("a path of the engine's group_paths.txt has no cell")
    unit_slack = {}
    for unit, body in re.findall(r"^Unit (\S+)\n(.*?)(?=^Unit |\Z)",
                                 read_strict(out / "unit_slack.txt"), re.M | re.S):
        ends = re.findall(r"^Endpoint (\S+), slack (\S+), from (\S+)$", body, re.M)
        if not ends:
            raise Missing(f"no endpoint of {unit} in the engine's unit_slack.txt")
        unit_slack[unit] = [(float(slack), start, end) for end, slack, start in ends]
    if not unit_slack or abs(min(v[0][0] for v in unit_slack.values()) - figures["wns"]) > 0.01:
        raise Missing("worst slack per unit of the engine does not match its worst slack")
    wns = figures["wns"]
    if (wns < 0) != bool(figures["failing"]) or (wns < 0) != bool(figures["paths"]):
        raise Missing("failing endpoints and worst slack of the engine disagree")
    figures["unit_slack"] = unit_slack

    # Units
    units = cell_usage(read_strict(out / "units" / "cells.txt"))
    if ENGINE_TOP not in units:
        raise Missing(f"no cell usage of {ENGINE_TOP} in the units build")
    instances = top_instances(read(out / "units" / f"{ENGINE_TOP}.v"), units, ENGINE_TOP)
    if not instances:
        raise Missing("no unit instance in the engine's units netlist")
    memo = {}
    figures["unit_rows"] = [(name, module, rollup(units, module, memo))
                            for name, module in sorted(instances.items())]
    figures["whole"] = rollup(units, ENGINE_TOP, memo)
    figures["unit_area"] = float(need(r"^area (\S+)$", read_strict(out / "units" / "results.txt"),
                                      "area of the engine's units build", re.M).group(1))
    return figures


def engine_lines(engine, top):
    """The engine's figures beside those of kt_top, then its units and paths."""
    lines = [f"POLICER ENGINE ({ENGINE_TOP}) BESIDE {top['name']}",
             f"  {'':<40} {top['name']:>12} {ENGINE_TOP:>12}"]
    rows = [
        ("cells", "cells", "{}"),
        ("flops", "flops", "{}"),
        ("area um2", "area", "{:.1f}"),
        (f"macros ({MACRO})", "macros", "{}"),
        ("multipliers", "multipliers", "{}"),
        ("worst setup slack before repair, ps", "wns", "{:+.1f}"),
        ("worst setup slack, layout estimate, ps", "estimate", "{:+d}"),
        ("endpoints below 0 ps before repair", "failing_count", "{}"),
    ]
    engine = dict(engine, multipliers=len(engine["products"]) + len(engine["mul_instances"]),
                  failing_count=len(engine["failing"]))
    for label, key, form in rows:
        lines.append(f"  {label:<40} {form.format(top[key]):>12} {form.format(engine[key]):>12}")
    lines.append("  multipliers in the engine: " + (", ".join(
        [f"{p['a']} x {p['b']} -> {p['y']} bits in {p['scope']}" for p in engine["products"]]
        + [f"{MUL_MODULE} {m['instance']}, {m['y']} bits" for m in engine["mul_instances"]])
        or "none"))
    lines.append(f"  of them built as products: {len(engine['planned'])}")
    lines.append("")

    lines.append("ENGINE AREA PER UNIT (build that keeps each module)")
    lines.append(f"  {'instance':<16} {'module':<16} {'cells':>8} {'area um2':>10} "
                 f"{'std cells':>10} {'flops':>7} {'macros':>6}")
    glue = dict(engine["whole"])
    for name, module, total in engine["unit_rows"] + [("(top level)", ENGINE_TOP, None)]:
        if total is None:
            total = glue
        else:
            for key in glue:
                glue[key] -= total[key]
        lines.append(f"  {name:<16} {module:<16} {total['cells']:>8} {total['area']:>10.1f} "
                     f"{total['area'] - total['macro_area']:>10.1f} {total['flops']:>7} "
                     f"{total['macros']:>6}")
    lines.append("")

    lines.append("ENGINE WORST ENDPOINTS PER UNIT BEFORE REPAIR")
    for unit, ends in sorted(engine["unit_slack"].items(), key=lambda i: i[1][0][0]):
        for index, (slack, start, end) in enumerate(ends):
            lines.append(f"  {unit if index == 0 else '':<16} {slack:+8.1f}  "
                         f"{short(start)} -> {short(end)}")
    lines.append("")

    lines.append("ENGINE PATHS BELOW 0 PS BEFORE REPAIR, PER UNIT "
                 "(worst path of each start and end group)")
    by_unit = defaultdict(list)
    for end, slack, _ in engine["failing"]:
        by_unit[unit_of(end)].append(slack)
    for unit in sorted(by_unit, key=lambda u: min(by_unit[u])):
        lines.append(f"  {unit}: {len(by_unit[unit])} endpoints, worst {min(by_unit[unit]):+.1f} ps")
        for path in sorted((p for p in engine["paths"] if unit_of(p["end"]) == unit),
                           key=lambda p: p["slack"]):
            lines.append(f"    {path['slack']:+8.1f}  {short(path['start'])} -> {short(path['end'])}")
            lines.append(f"              {path['cells']} cells, {path['adders']} adder cells, "
                         f"{path['wide']:.0f} ps on nets of over {WIDE_FANOUT} readers")
    if not by_unit:
        lines.append("  none")
    lines.append("")
    return lines


# ---------------------------------------------------------------------------
# MAIN
# ---------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Print the figures of make synth; fail on a missing report or a failed check.")
    parser.add_argument("folder", type=Path)
    parser.add_argument("--write", type=Path, help="also write the summary here")
    parser.add_argument("--top", default="kt_top")
    parser.add_argument("--engine", type=Path, help=f"folder of the {ENGINE_TOP} builds")
    args = parser.parse_args()
    out = args.folder
    lines = []
    failed = []
    checks = []

    def say(text=""):
        lines.append(text)

    def check(ok, text):
        say(f"  [{'pass' if ok else 'FAIL'}] {text}")
        checks.append(text)
        if not ok:
            failed.append(text)

    try:
        # Timing
        log = read(out / "synth.log")
        note = need(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                    r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log,
                    "FLOW-040 note in synth.log")
        estimate_slack = int(note.group(6)) * (1 if note.group(5) == "met with" else -1)
        period = int(note.group(4))
        results = read(out / "results.txt")
        wns = float(need(r"^worst slack (\S+)$", results, "worst slack", re.M).group(1))
        tns = float(need(r"^total negative slack (\S+)$", results, "total negative slack",
                         re.M).group(1))
        cells = int(need(r"^cells (\d+)$", results, "cell count", re.M).group(1))
        registers = int(need(r"^registers (\d+)$", results, "register count", re.M).group(1))
        area = float(need(r"^area (\S+)$", results, "area", re.M).group(1))
        failing = [
            (m.group(1), float(m.group(2)), m.group(3))
            for m in re.finditer(r"^Endpoint (\S+), slack (\S+), from (\S+)$",
                                 read(out / "failing.txt"), re.M)
        ]
        paths = paths_of(read(out / "group_paths.txt"))
        unit_slack = {}
        for unit, body in re.findall(r"^Unit (\S+)\n(.*?)(?=^Unit |\Z)", read(out / "unit_slack.txt"),
                                     re.M | re.S):
            worst = re.search(r"^Endpoint (\S+), slack (\S+), from (\S+)$", body, re.M)
            if not worst:
                raise Missing(f"no endpoint of {unit} in unit_slack.txt")
            unit_slack[unit] = (float(worst.group(2)), worst.group(3), worst.group(1))
        if not unit_slack or abs(min(v[0] for v in unit_slack.values()) - wns) > 0.01:
            raise Missing("worst slack per unit does not match the worst slack")
        if (wns < 0) != bool(failing) or (wns < 0) != bool(paths):
            raise Missing("failing endpoints and worst slack disagree: a report is cut")

        # Cells of the flat netlist
        flat = cell_usage(read(out / "cells.txt"))
        if args.top not in flat:
            raise Missing(f"no cell usage of {args.top}")
        top_types = flat[args.top]["types"]
        macros, macro_area = top_types.get(MACRO, (0, 0.0))
        flops = flops_of(top_types)
        latches = latches_of(top_types)

        # Register bits that synthesis dropped, by unit and reason
        dropped = defaultdict(lambda: defaultdict(int))
        removed = read(out / "removed.txt")
        need(r"^# source\tclass\twhy$", removed, "head of removed.txt", re.M)
        for source, kind, why in re.findall(r"^([^#\t]\S*)\t(\S+)\t(.*)$", removed, re.M):
            if kind != "kept":
                dropped[unit_of(source)][why] += 1

        # Products: operators, and instances of the shared multiplier, whose
        # rows the reference keeps as sums
        reference = read(out / "reference.json")
        products = products_of(reference)
        planned = re.findall(r"product (\d+) x (\d+)", read(out / "estimate.txt"))

        # Units
        units = cell_usage(read(out / "units" / "cells.txt"))
        if args.top not in units:
            raise Missing(f"no cell usage of {args.top} in the units build")
        instances = top_instances(read(out / "units" / f"{args.top}.v"), units, args.top)
        if not instances:
            raise Missing("no unit instance in the units netlist")
        multipliers = multipliers_of(reference, read(out / "reference.found"))
        if not products and not multipliers:
            raise Missing(f"no multiplier found, neither a product of two variables nor "
                          f"an instance of {MUL_MODULE}")
        memo = {}
        unit_rows = [(name, module, rollup(units, module, memo))
                     for name, module in sorted(instances.items())]
        whole = rollup(units, args.top, memo)
        unit_results = read(out / "units" / "results.txt")
        unit_area = float(need(r"^area (\S+)$", unit_results, "area of the units build",
                               re.M).group(1))
        engine = engine_figures(args.engine) if args.engine else None
    except (Missing, json.JSONDecodeError, KeyError) as error:
        print(f"synth summary: report missing or unreadable: {error}", file=sys.stderr)
        return 1

    say(f"Synthesis of {args.top} at the slow corner (ASAP7 RVT SS), clock {period} ps")
    say()
    say("TIMING")
    say(f"  worst setup slack, estimate of the layout (FLOW-040): {estimate_slack:+d} ps")
    say(f"  worst setup slack before repair, ideal clock:         {wns:+.1f} ps")
    say(f"  total negative slack before repair:                   {tns:.1f} ps")
    say(f"  endpoints below 0 ps before repair:                   {len(failing)}")
    say()
    say("AREA AND CELLS")
    say(f"  cells:       {cells}")
    say(f"  area:        {area:.1f} um2 ({area - macro_area:.1f} in standard cells, "
        f"{macro_area:.1f} in macros)")
    say(f"  flops:       {flops} (registers {registers}, latches {latches})")
    say(f"  macros:      {macros} x {MACRO}")
    say()
    say(f"MULTIPLIERS: {len(products) + len(multipliers)}")
    for product in products:
        say(f"  {product['a']} x {product['b']} -> {product['y']} bits in {product['scope']}, "
            f"operator")
    for multiplier in multipliers:
        say(f"  {multiplier['y']} bits in {multiplier['scope']}, {MUL_MODULE} "
            f"{multiplier['instance']}")
    say(f"  {len(planned)} operators built as products: "
        + ", ".join(f"{a} x {b}" for a, b in planned))
    say()
    say("REGISTER BITS OF THE RTL WITHOUT A FLOP, PER UNIT")
    for unit in sorted(dropped):
        say(f"  {unit:<16} " + ", ".join(f"{count} {why}" for why, count in
                                         sorted(dropped[unit].items(), key=lambda i: -i[1])))
    if not dropped:
        say("  none")
    say()
    say("AREA PER UNIT (build that keeps each module)")
    say(f"  {'instance':<16} {'module':<16} {'cells':>8} {'area um2':>10} "
        f"{'std cells':>10} {'flops':>7} {'macros':>6}")
    glue = dict(whole)
    for name, module, total in unit_rows:
        say(f"  {name:<16} {module:<16} {total['cells']:>8} {total['area']:>10.1f} "
            f"{total['area'] - total['macro_area']:>10.1f} {total['flops']:>7} "
            f"{total['macros']:>6}")
        for key in glue:
            glue[key] -= total[key]
    say(f"  {'(top level)':<16} {args.top:<16} {glue['cells']:>8} {glue['area']:>10.1f} "
        f"{glue['area'] - glue['macro_area']:>10.1f} {glue['flops']:>7} {glue['macros']:>6}")
    say(f"  {'(all)':<16} {'':<16} {whole['cells']:>8} {whole['area']:>10.1f} "
        f"{whole['area'] - whole['macro_area']:>10.1f} {whole['flops']:>7} "
        f"{whole['macros']:>6}")
    say()
    say("WORST SETUP SLACK PER UNIT BEFORE REPAIR")
    for unit, (slack, start, end) in sorted(unit_slack.items(), key=lambda i: i[1][0]):
        say(f"  {unit:<16} {slack:+8.1f}  {short(start)} -> {short(end)}")
    say()
    say("PATHS BELOW 0 PS BEFORE REPAIR, PER UNIT (worst path of each start and end group)")
    by_unit = defaultdict(list)
    for end, slack, _ in failing:
        by_unit[unit_of(end)].append(slack)
    for unit in sorted(by_unit, key=lambda u: min(by_unit[u])):
        say(f"  {unit}: {len(by_unit[unit])} endpoints, worst {min(by_unit[unit]):+.1f} ps")
        for path in sorted((p for p in paths if unit_of(p["end"]) == unit),
                           key=lambda p: p["slack"]):
            say(f"    {path['slack']:+8.1f}  {short(path['start'])} -> {short(path['end'])}")
            say(f"              {path['cells']} cells, {path['adders']} adder cells, "
                f"{path['wide']:.0f} ps on nets of over {WIDE_FANOUT} readers")
    if not failing:
        say("  none")
    say()
    if engine:
        lines += engine_lines(engine, {
            "name": args.top, "cells": cells, "flops": flops, "area": area, "macros": macros,
            "multipliers": len(products) + len(multipliers), "wns": wns,
            "estimate": estimate_slack,
            "failing_count": len(failing)})
    say("CHECKS")
    check(macros == MACROS_EXPECTED, f"{macros} macros, {MACROS_EXPECTED} expected")
    alu = [name for name, module in instances.items() if module == ALU_MODULE]
    in_alu = [p for p in products
              if p["a"] == PRODUCT_WIDTH and p["b"] == PRODUCT_WIDTH
              and unit_of(p["scope"]) in alu]
    in_alu += [m for m in multipliers
               if m["y"] == 2 * PRODUCT_WIDTH and unit_of(m["scope"]) in alu]
    count = len(products) + len(multipliers)
    check(count == PRODUCTS_EXPECTED and len(in_alu) == PRODUCTS_EXPECTED,
          f"{count} multipliers, {len(in_alu)} of them with {2 * PRODUCT_WIDTH}-bit products "
          f"in {ALU_MODULE}; exactly {PRODUCTS_EXPECTED} expected")
    built = sum(1 for a, b in planned if int(a) == PRODUCT_WIDTH and int(b) == PRODUCT_WIDTH)
    check(built == len(products) and len(planned) == len(products),
          f"{built} of {len(planned)} operators built as products are {PRODUCT_WIDTH} x "
          f"{PRODUCT_WIDTH}, {len(products)} written as *")
    check(latches == 0, f"{latches} latches")
    check(abs(whole["area"] - unit_area) < 0.01 * unit_area,
          f"units add up to {whole['area']:.1f} of {unit_area:.1f} um2")
    check(estimate_slack >= 0, f"estimate of the layout {estimate_slack:+d} ps")
    if engine:
        check(engine["macros"] == ENGINE_MACROS_EXPECTED,
              f"engine: {engine['macros']} macros, {ENGINE_MACROS_EXPECTED} expected")
        engine_count = len(engine["products"]) + len(engine["mul_instances"])
        check(engine_count == ENGINE_PRODUCTS_EXPECTED,
              f"engine: {engine_count} multipliers, exactly {ENGINE_PRODUCTS_EXPECTED} expected")
        check(engine["latches"] == 0, f"engine: {engine['latches']} latches")
        check(abs(engine["whole"]["area"] - engine["unit_area"]) < 0.01 * engine["unit_area"],
              f"engine: units add up to {engine['whole']['area']:.1f} of "
              f"{engine['unit_area']:.1f} um2")
        check(engine["estimate"] >= 0, f"engine: estimate of the layout {engine['estimate']:+d} ps")
    say()

    # The slack before repair is a target of the RTL, reported as met or
    # missed. It does not fail the run, so the netlist still serves the
    # gate-level runs.
    say("TARGET: WORST SETUP SLACK BEFORE REPAIR, 0 PS OR MORE")
    say(f"  [{'met' if wns >= 0 else 'MISSED'}] {args.top} {wns:+.1f} ps")
    if engine:
        say(f"  [{'met' if engine['wns'] >= 0 else 'MISSED'}] {ENGINE_TOP} {engine['wns']:+.1f} ps")
    say()
    say(f"synth summary: {len(failed)} of {len(checks)} checks failed" if failed
        else f"synth summary: all {len(checks)} checks passed")

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.write:
        args.write.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
