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
            if cell != "cells":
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
# REPORTS
# ---------------------------------------------------------------------------
ENGINE_TOP = "kt_pol_top"
ENGINE_MACROS_EXPECTED = 36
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
    "removed.txt": [
        r"# .*",
        r"[^#\t]\S*\t\S+\t.+",
    ],
    "estimate.txt": [
        r"Module \S+: period [\d.]+, of which the aim leaves [\d.]+ unused",
        r"Figures \(ps, fF\): .+",
        r"Times count from the edge at the registers\. .+",
        r"Path from \S+ to \S+: starts at [-\d.]+, arrives at [-\d.]+, is needed at [-\d.]+, "
        r"slack -?[\d.]+",
        r"\s+arrival\s+load\s+slew\s+pins\s+cell",
        r"\s+[-\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+ \(.+\)",
        r"Operators that were built whole, as planned before mapping "
        r"\(area, time of inputs, time of outputs\):",
        r"\s+[\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+ bits, .+",
    ],
    "reference.found": [
        r"(wire|memory|module|box) \S+",
        r"(file|x|z|undriven|init|latch|async|full_case|parallel_case|case_equality|timing|checks"
        r"|library|warning) .+",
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


def planned_products(path):
    """Operators that synthesis planned as products, from the estimate.

    An operator line that names a product in another form than A x B stops
    the summary, so a product is never counted as some other operator.
    """
    text = read_strict(path)
    head, found, operators = text.partition("Operators that were built whole")
    if not found:
        raise Missing(f"no list of operators in {path}")
    operator = r"^\s+[\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+ bits, (.+)$"
    if re.search(operator, head, re.M):
        raise Missing(f"an operator line of {path} stands before the list")
    planned = []
    for kind in re.findall(operator, operators, re.M):
        if "product" in kind:
            match = re.match(r"product (\d+) x (\d+), ", kind)
            if not match:
                raise Missing(f"unparsed product in {path}: {kind!r}")
            planned.append(match.groups())
    return planned


def block_figures(out, top):
    """Figures of one block's flat build and its units build."""
    log = read(out / "synth.log")
    note = need(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log,
                f"FLOW-040 note in {out / 'synth.log'}")
    results = read_strict(out / "results.txt")
    figures = {
        "name": top,
        "period": int(note.group(4)),
        "estimate": int(note.group(6)) * (1 if note.group(5) == "met with" else -1),
        "wns": float(need(r"^worst slack (\S+)$", results, f"worst slack of {top}",
                          re.M).group(1)),
        "tns": float(need(r"^total negative slack (\S+)$", results,
                          f"total negative slack of {top}", re.M).group(1)),
        "cells": int(need(r"^cells (\d+)$", results, f"cell count of {top}", re.M).group(1)),
        "registers": int(need(r"^registers (\d+)$", results, f"register count of {top}",
                              re.M).group(1)),
        "area": float(need(r"^area (\S+)$", results, f"area of {top}", re.M).group(1)),
    }

    # Cells
    flat = cell_usage(read_strict(out / "cells.txt"))
    if top not in flat:
        raise Missing(f"no cell usage of {top}")
    types = flat[top]["types"]
    figures["macros"], figures["macro_area"] = types.get(MACRO, (0, 0.0))
    figures["flops"] = flops_of(types)
    figures["latches"] = latches_of(types)
    if flat[top]["cells"] != figures["cells"]:
        raise Missing(f"cell counts of {top}'s results.txt and cells.txt disagree")
    if figures["flops"] + figures["latches"] != figures["registers"]:
        raise Missing(f"flops and latches of {top} do not add up to its registers")

    # Register bits that synthesis dropped, by unit and reason
    removed = read_strict(out / "removed.txt")
    need(r"^# source\tclass\twhy$", removed, f"head of {top}'s removed.txt", re.M)
    dropped = defaultdict(lambda: defaultdict(int))
    for source, kind, why in re.findall(r"^([^#\t]\S*)\t(\S+)\t(.*)$", removed, re.M):
        if kind != "kept":
            dropped[unit_of(source)][why] += 1
    figures["dropped"] = dropped

    # Products: operators, and instances of the shared multiplier, whose
    # rows the reference keeps as sums
    reference = read(out / "reference.json")
    figures["products"] = products_of(reference)
    figures["mul_instances"] = multipliers_of(reference, read_strict(out / "reference.found"))
    if not figures["products"] and not figures["mul_instances"]:
        raise Missing(f"no multiplier found in {top}, neither a product of two variables nor "
                      f"an instance of {MUL_MODULE}")
    figures["planned"] = planned_products(out / "estimate.txt")

    # Timing
    figures["failing"] = [
        (m.group(1), float(m.group(2)), m.group(3))
        for m in re.finditer(r"^Endpoint (\S+), slack (\S+), from (\S+)$",
                             read_strict(out / "failing.txt"), re.M)
    ]
    # Slacks are printed to 0.1 fs, so the sum may drift from the total by
    # up to 0.05 fs an endpoint
    failing_sum = sum(slack for _, slack, _ in figures["failing"])
    if abs(failing_sum - figures["tns"]) > 0.01 + 0.0001 * len(figures["failing"]):
        raise Missing(f"failing endpoints of {top} add up to {failing_sum:.4f} ps, not to its "
                      f"total negative slack: a report is cut")
    worst_failing = min((slack for _, slack, _ in figures["failing"]), default=figures["wns"])
    if abs(worst_failing - figures["wns"]) > 0.01:
        raise Missing(f"worst failing endpoint of {top} is not its worst slack")
    group_paths = read_strict(out / "group_paths.txt")
    figures["paths"] = paths_of(group_paths)
    if len(figures["paths"]) != len(re.findall(r"^Endpoint ", group_paths, re.M)):
        raise Missing(f"a path of {top}'s group_paths.txt has no start point")
    if any(path["cells"] < 1 for path in figures["paths"]):
        raise Missing(f"a path of {top}'s group_paths.txt has no cell")
    unit_slack = {}
    for unit, body in re.findall(r"^Unit (\S+)\n(.*?)(?=^Unit |\Z)",
                                 read_strict(out / "unit_slack.txt"), re.M | re.S):
        ends = re.findall(r"^Endpoint (\S+), slack (\S+), from (\S+)$", body, re.M)
        if not ends:
            raise Missing(f"no endpoint of {unit} in {top}'s unit_slack.txt")
        unit_slack[unit] = [(float(slack), start, end) for end, slack, start in ends]
    if not unit_slack or abs(min(v[0][0] for v in unit_slack.values()) - figures["wns"]) > 0.01:
        raise Missing(f"worst slack per unit of {top} does not match its worst slack")
    wns = figures["wns"]
    if (wns < 0) != bool(figures["failing"]) or (wns < 0) != bool(figures["paths"]):
        raise Missing(f"failing endpoints and worst slack of {top} disagree: a report is cut")
    figures["unit_slack"] = unit_slack

    # Units
    units = cell_usage(read_strict(out / "units" / "cells.txt"))
    if top not in units:
        raise Missing(f"no cell usage of {top} in the units build")
    instances = top_instances(read(out / "units" / f"{top}.v"), units, top)
    if not instances:
        raise Missing(f"no unit instance in {top}'s units netlist")
    memo = {}
    figures["instances"] = instances
    figures["unit_rows"] = [(name, module, rollup(units, module, memo))
                            for name, module in sorted(instances.items())]
    figures["whole"] = rollup(units, top, memo)
    figures["unit_area"] = float(need(r"^area (\S+)$", read_strict(out / "units" / "results.txt"),
                                      f"area of {top}'s units build", re.M).group(1))
    figures["multipliers"] = len(figures["products"]) + len(figures["mul_instances"])
    figures["failing_count"] = len(figures["failing"])
    return figures


ACL_TOP = "kt_acl_top"
ACL_MACROS_EXPECTED = 18


def acl_figures(out):
    """Figures of the ACL's single flat build."""
    log = read(out / "synth.log")
    note = need(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log,
                f"FLOW-040 note in {out / 'synth.log'}")
    results = read_strict(out / "results.txt")
    figures = {
        "estimate": int(note.group(6)) * (1 if note.group(5) == "met with" else -1),
        "wns": float(need(r"^worst slack (\S+)$", results, "worst slack of the ACL",
                          re.M).group(1)),
        "tns": float(need(r"^total negative slack (\S+)$", results,
                          "total negative slack of the ACL", re.M).group(1)),
        "cells": int(need(r"^cells (\d+)$", results, "cell count of the ACL", re.M).group(1)),
        "registers": int(need(r"^registers (\d+)$", results, "register count of the ACL",
                              re.M).group(1)),
        "area": float(need(r"^area (\S+)$", results, "area of the ACL", re.M).group(1)),
    }
    flat = cell_usage(read_strict(out / "cells.txt"))
    if ACL_TOP not in flat:
        raise Missing(f"no cell usage of {ACL_TOP}")
    types = flat[ACL_TOP]["types"]
    figures["macros"], figures["macro_area"] = types.get(MACRO, (0, 0.0))
    figures["flops"] = flops_of(types)
    figures["latches"] = latches_of(types)
    if figures["flops"] + figures["latches"] != figures["registers"]:
        raise Missing(f"flops and latches of {ACL_TOP} do not add up to its registers")

    reference = read(out / "reference.json")
    figures["products"] = products_of(reference)
    figures["mul_instances"] = multipliers_of(reference, read_strict(out / "reference.found"))
    figures["multipliers"] = len(figures["products"]) + len(figures["mul_instances"])
    figures["planned"] = planned_products(out / "estimate.txt")

    figures["failing"] = [
        (m.group(1), float(m.group(2)), m.group(3))
        for m in re.finditer(r"^Endpoint (\S+), slack (\S+), from (\S+)$",
                             read_strict(out / "failing.txt"), re.M)
    ]
    if (figures["wns"] < 0) != bool(figures["failing"]):
        raise Missing(f"failing endpoints and worst slack of {ACL_TOP} disagree: a report is cut")
    unit_slack = {}
    for unit, body in re.findall(r"^Unit (\S+)\n(.*?)(?=^Unit |\Z)",
                                 read_strict(out / "unit_slack.txt"), re.M | re.S):
        ends = re.findall(r"^Endpoint (\S+), slack (\S+), from (\S+)$", body, re.M)
        if not ends:
            raise Missing(f"no endpoint of {unit} in {ACL_TOP}'s unit_slack.txt")
        unit_slack[unit] = [(float(slack), start, end) for end, slack, start in ends]
    if not unit_slack or abs(min(v[0][0] for v in unit_slack.values()) - figures["wns"]) > 0.01:
        raise Missing(f"worst slack per unit of {ACL_TOP} does not match its worst slack")
    figures["unit_slack"] = unit_slack
    return figures


def acl_lines(acl):
    """The ACL's figures and its worst endpoints per unit."""
    area, macro_area = acl["area"], acl["macro_area"]
    lines = [f"PREFIX AND RANGE ACL ({ACL_TOP}), ONE FLAT BUILD",
             f"  worst setup slack, estimate of the layout (FLOW-040): {acl['estimate']:+d} ps",
             f"  worst setup slack before repair, ideal clock:         {acl['wns']:+.1f} ps",
             f"  total negative slack before repair:                   {acl['tns']:.1f} ps",
             f"  endpoints below 0 ps before repair:                   {len(acl['failing'])}",
             f"  cells:       {acl['cells']}",
             f"  area:        {area:.1f} um2 ({area - macro_area:.1f} in standard cells, "
             f"{macro_area:.1f} in macros)",
             f"  flops:       {acl['flops']} (registers {acl['registers']}, "
             f"latches {acl['latches']})",
             f"  macros:      {acl['macros']} x {MACRO}",
             f"  multipliers: {acl['multipliers']}, {len(acl['planned'])} operators built as "
             f"products",
             "  worst setup slack per unit before repair:"]
    for unit, ends in sorted(acl["unit_slack"].items(), key=lambda i: i[1][0][0]):
        slack, start, end = ends[0]
        lines.append(f"    {unit:<16} {slack:+8.1f}  {short(start)} -> {short(end)}")
    lines.append("")
    return lines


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
# RESET RELEASE
# ---------------------------------------------------------------------------
RESET_CHECKS = [(check, corner) for corner in ("WC", "BC") for check in ("recovery", "removal")]
RESET_SOURCES = ("net", "input")  # from the synchronizer, from rst_ni into it


def reset_figures(folder, top):
    """Recovery and removal of one block, timed after the clock tree."""
    path = folder / top / "reports" / "asap7" / top / "base" / "4_reset_release.rpt"
    figures = {"untimed": defaultdict(list)}
    for number, line in enumerate(read(path).splitlines(), 1):
        if match := re.fullmatch(r"reset_pins (\d+)", line):
            if "pins" in figures:
                raise Missing(f"two counts of reset pins in {path}")
            figures["pins"] = int(match.group(1))
        elif match := re.fullmatch(
                r"(recovery|removal) (WC|BC) (net|input) endpoints (\d+) wns (-?\d+\.\d+)", line):
            key = (match.group(1), match.group(2), match.group(3))
            if key in figures:
                raise Missing(f"{key[0]} at {key[1]} from {key[2]} twice in {path}")
            # A slack printed as -0.000 is a violation below the printed digits
            figures[key] = (int(match.group(4)), float(match.group(5)),
                            match.group(5).startswith("-"))
        elif match := re.fullmatch(r"untimed (recovery|removal) (WC|BC) (\S+)", line):
            figures["untimed"][(match.group(1), match.group(2))].append(match.group(3))
        else:
            raise Missing(f"unparsed line {number} of {path}: {line.strip()!r}")
    if "pins" not in figures:
        raise Missing(f"no count of reset pins in {path}")
    return figures


def reset_lines(resets):
    lines = ["RESET RELEASE AFTER THE CLOCK TREE (reset net buffered by placement), ps",
             "  net: synchronizer to reset pins, input: rst_ni to the synchronizer"]
    lines.append(f"  {'block':<12} {'from':<6} {'pins':>6} " +
                 " ".join(f"{c + ' ' + k:>12}" for c, k in RESET_CHECKS))
    for top, figures in resets.items():
        for source in RESET_SOURCES:
            counts = {figures[key + (source,)][0] for key in RESET_CHECKS
                      if key + (source,) in figures}
            pins = str(counts.pop()) if len(counts) == 1 else "?"
            cells = []
            for key in RESET_CHECKS:
                full = key + (source,)
                cells.append(f"{figures[full][1]:>+12.1f}" if full in figures else f"{'missing':>12}")
            lines.append(f"  {top:<12} {source:<6} {pins:>6} " + " ".join(cells))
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
    parser.add_argument("--acl", type=Path, help=f"folder of the {ACL_TOP} build")
    parser.add_argument("--reset", type=Path, help="folder of the reset release runs")
    args = parser.parse_args()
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
        top = block_figures(args.folder, args.top)
        engine = block_figures(args.engine, ENGINE_TOP) if args.engine else None
        acl = acl_figures(args.acl) if args.acl else None
        tops = [args.top] + ([ENGINE_TOP] if engine else []) + ([ACL_TOP] if acl else [])
        resets = {t: reset_figures(args.reset, t) for t in tops} if args.reset else {}
    except (Missing, json.JSONDecodeError, KeyError) as error:
        print(f"synth summary: report missing or unreadable: {error}", file=sys.stderr)
        return 1

    name = args.top
    say(f"Synthesis of {name} at the slow corner (ASAP7 RVT SS), clock {top['period']} ps")
    say()
    say("TIMING")
    say(f"  worst setup slack, estimate of the layout (FLOW-040): {top['estimate']:+d} ps")
    say(f"  worst setup slack before repair, ideal clock:         {top['wns']:+.1f} ps")
    say(f"  total negative slack before repair:                   {top['tns']:.1f} ps")
    say(f"  endpoints below 0 ps before repair:                   {top['failing_count']}")
    say()
    say("AREA AND CELLS")
    area, macro_area = top["area"], top["macro_area"]
    say(f"  cells:       {top['cells']}")
    say(f"  area:        {area:.1f} um2 ({area - macro_area:.1f} in standard cells, "
        f"{macro_area:.1f} in macros)")
    say(f"  flops:       {top['flops']} (registers {top['registers']}, latches {top['latches']})")
    say(f"  macros:      {top['macros']} x {MACRO}")
    say()
    say(f"MULTIPLIERS: {top['multipliers']}")
    for product in top["products"]:
        say(f"  {product['a']} x {product['b']} -> {product['y']} bits in {product['scope']}, "
            f"operator")
    for multiplier in top["mul_instances"]:
        say(f"  {multiplier['y']} bits in {multiplier['scope']}, {MUL_MODULE} "
            f"{multiplier['instance']}")
    say(f"  {len(top['planned'])} operators built as products: "
        + ", ".join(f"{a} x {b}" for a, b in top["planned"]))
    say()
    say("REGISTER BITS OF THE RTL WITHOUT A FLOP, PER UNIT")
    dropped = top["dropped"]
    for unit in sorted(dropped):
        say(f"  {unit:<16} " + ", ".join(f"{count} {why}" for why, count in
                                         sorted(dropped[unit].items(), key=lambda i: -i[1])))
    if not dropped:
        say("  none")
    say()
    say("AREA PER UNIT (build that keeps each module)")
    say(f"  {'instance':<16} {'module':<16} {'cells':>8} {'area um2':>10} "
        f"{'std cells':>10} {'flops':>7} {'macros':>6}")
    whole = top["whole"]
    glue = dict(whole)
    for instance, module, total in top["unit_rows"]:
        say(f"  {instance:<16} {module:<16} {total['cells']:>8} {total['area']:>10.1f} "
            f"{total['area'] - total['macro_area']:>10.1f} {total['flops']:>7} "
            f"{total['macros']:>6}")
        for key in glue:
            glue[key] -= total[key]
    say(f"  {'(top level)':<16} {name:<16} {glue['cells']:>8} {glue['area']:>10.1f} "
        f"{glue['area'] - glue['macro_area']:>10.1f} {glue['flops']:>7} {glue['macros']:>6}")
    say(f"  {'(all)':<16} {'':<16} {whole['cells']:>8} {whole['area']:>10.1f} "
        f"{whole['area'] - whole['macro_area']:>10.1f} {whole['flops']:>7} "
        f"{whole['macros']:>6}")
    say()
    say("WORST SETUP SLACK PER UNIT BEFORE REPAIR")
    for unit, ends in sorted(top["unit_slack"].items(), key=lambda i: i[1][0][0]):
        slack, start, end = ends[0]
        say(f"  {unit:<16} {slack:+8.1f}  {short(start)} -> {short(end)}")
    say()
    say("PATHS BELOW 0 PS BEFORE REPAIR, PER UNIT (worst path of each start and end group)")
    by_unit = defaultdict(list)
    for end, slack, _ in top["failing"]:
        by_unit[unit_of(end)].append(slack)
    for unit in sorted(by_unit, key=lambda u: min(by_unit[u])):
        say(f"  {unit}: {len(by_unit[unit])} endpoints, worst {min(by_unit[unit]):+.1f} ps")
        for path in sorted((p for p in top["paths"] if unit_of(p["end"]) == unit),
                           key=lambda p: p["slack"]):
            say(f"    {path['slack']:+8.1f}  {short(path['start'])} -> {short(path['end'])}")
            say(f"              {path['cells']} cells, {path['adders']} adder cells, "
                f"{path['wide']:.0f} ps on nets of over {WIDE_FANOUT} readers")
    if not top["failing"]:
        say("  none")
    say()
    if engine:
        lines += engine_lines(engine, top)
    if acl:
        lines += acl_lines(acl)
    if resets:
        lines += reset_lines(resets)
    say("CHECKS")
    macros = top["macros"]
    check(macros == MACROS_EXPECTED, f"{macros} macros, {MACROS_EXPECTED} expected")
    alu = [instance for instance, module in top["instances"].items() if module == ALU_MODULE]
    in_alu = [p for p in top["products"]
              if p["a"] == PRODUCT_WIDTH and p["b"] == PRODUCT_WIDTH
              and unit_of(p["scope"]) in alu]
    in_alu += [m for m in top["mul_instances"]
               if m["y"] == 2 * PRODUCT_WIDTH and unit_of(m["scope"]) in alu]
    count = top["multipliers"]
    check(count == PRODUCTS_EXPECTED and len(in_alu) == PRODUCTS_EXPECTED,
          f"{count} multipliers, {len(in_alu)} of them with {2 * PRODUCT_WIDTH}-bit products "
          f"in {ALU_MODULE}; exactly {PRODUCTS_EXPECTED} expected")
    products, planned = top["products"], top["planned"]
    built = sum(1 for a, b in planned if int(a) == PRODUCT_WIDTH and int(b) == PRODUCT_WIDTH)
    check(built == len(products) and len(planned) == len(products),
          f"{built} of {len(planned)} operators built as products are {PRODUCT_WIDTH} x "
          f"{PRODUCT_WIDTH}, {len(products)} written as *")
    check(top["latches"] == 0, f"{top['latches']} latches")
    check(abs(whole["area"] - top["unit_area"]) < 0.01 * top["unit_area"],
          f"units add up to {whole['area']:.1f} of {top['unit_area']:.1f} um2")
    check(top["estimate"] >= 0, f"estimate of the layout {top['estimate']:+d} ps")
    if engine:
        check(engine["macros"] == ENGINE_MACROS_EXPECTED,
              f"engine: {engine['macros']} macros, {ENGINE_MACROS_EXPECTED} expected")
        check(engine["multipliers"] == ENGINE_PRODUCTS_EXPECTED,
              f"engine: {engine['multipliers']} multipliers, exactly {ENGINE_PRODUCTS_EXPECTED} "
              f"expected")
        check(engine["latches"] == 0, f"engine: {engine['latches']} latches")
        check(abs(engine["whole"]["area"] - engine["unit_area"]) < 0.01 * engine["unit_area"],
              f"engine: units add up to {engine['whole']['area']:.1f} of "
              f"{engine['unit_area']:.1f} um2")
        check(engine["estimate"] >= 0, f"engine: estimate of the layout {engine['estimate']:+d} ps")
    if acl:
        check(acl["macros"] == ACL_MACROS_EXPECTED,
              f"ACL: {acl['macros']} macros, {ACL_MACROS_EXPECTED} expected")
        check(acl["multipliers"] == 0 and not acl["planned"],
              f"ACL: {acl['multipliers']} multipliers and {len(acl['planned'])} operators built "
              f"as products, none expected")
        check(acl["latches"] == 0, f"ACL: {acl['latches']} latches")
        check(acl["estimate"] >= 0, f"ACL: estimate of the layout {acl['estimate']:+d} ps")
    for top_name, figures in resets.items():
        for check_name, corner in RESET_CHECKS:
            total = 0
            for source in RESET_SOURCES:
                key = (check_name, corner, source)
                if key not in figures:
                    check(False, f"{top_name}: no {check_name} slack at {corner} from {source}")
                    continue
                endpoints, slack, negative = figures[key]
                total += endpoints
                check(not negative and endpoints > 0,
                      f"{top_name}: worst {check_name} slack at {corner} from {source} "
                      f"{slack:+.1f} ps over {endpoints} reset pins")
            untimed = figures["untimed"][(check_name, corner)]
            check(not untimed and total == figures["pins"],
                  f"{top_name}: {total} of {figures['pins']} reset pins timed for "
                  f"{check_name} at {corner}, untimed: {', '.join(untimed) or 'none'}")
    say()

    # The slack before repair is a target of the RTL, reported as met or
    # missed. It does not fail the run, so the netlist still serves the
    # gate-level runs.
    say("TARGET: WORST SETUP SLACK BEFORE REPAIR, 0 PS OR MORE")
    say(f"  [{'met' if top['wns'] >= 0 else 'MISSED'}] {name} {top['wns']:+.1f} ps")
    if engine:
        say(f"  [{'met' if engine['wns'] >= 0 else 'MISSED'}] {ENGINE_TOP} {engine['wns']:+.1f} ps")
    if acl:
        say(f"  [{'met' if acl['wns'] >= 0 else 'MISSED'}] {ACL_TOP} {acl['wns']:+.1f} ps")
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
