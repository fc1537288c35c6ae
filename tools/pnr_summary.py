#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
CLOCK = "clk_i"
PERIOD = 2083.0
NUMBER = r"-?\d+\.\d+"

# Commands that the routed design's SDC may hold: the clock, the port budgets
# and the fan-out limit. An exception, a case analysis or any other command
# would change what is timed, so it fails the unit.
SDC_COMMANDS = {"create_clock", "current_design", "set_input_delay", "set_output_delay",
                "set_max_fanout", "set_propagated_clock"}
# Commands that may stand in brackets, as object queries
SDC_QUERIES = {"current_design", "get_clocks", "get_pins", "get_ports", "get_cells", "get_nets",
               "all_inputs", "all_outputs", "all_clocks"}


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def need(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise Missing(f"no {what} found")
    return match


def signoff_lines(text):
    """Every line of 6_signoff.rpt in one known form, each exactly once."""
    forms = {"nets": r"nets (\d+)", "unrouted": r"unrouted (\d+)",
             "clock": rf"clock (\S+) period ({NUMBER}) propagated ([01])",
             "flops": r"flops (\d+)", "reset_pins": r"reset_pins (\d+)"}
    forms.update({f"{c} {k}": rf"{c} {k} endpoints (\d+) wns ({NUMBER}) tns ({NUMBER})"
                  for c in CHECKS for k in CORNERS})
    forms.update({f"{c} {k}": rf"{c} {k} timed (\d+) wns ({NUMBER}|none)"
                  for c in RESET_CHECKS for k in CORNERS})
    seen = {}
    for line in text.splitlines():
        for key, form in forms.items():
            match = re.fullmatch(form, line)
            if match:
                if key in seen:
                    raise Missing(f"'{key}' given twice in 6_signoff.rpt")
                seen[key] = match.groups()
                break
        else:
            raise Missing(f"unknown line in 6_signoff.rpt: '{line}'")
    return seen


def figures(unit_dir, unit):
    results = unit_dir / "flow" / "results" / "asap7" / unit / "base"
    logs = unit_dir / "flow" / "logs" / "asap7" / unit / "base"
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    found = {}

    # Synthesis
    note = need(r"FLOW-040\] (\d+) cells", read(unit_dir / "synth" / "synth.log"),
                "cell count in the synthesis log")
    found["synth_cells"] = int(note.group(1))

    # Layout
    final = json.loads(read(logs / "6_report.json"))
    for key in ("finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
                "finish__design__instance__count__class:tap_cell"):
        if key not in final:
            raise Missing(f"{key} not in 6_report.json")
    found["cells"] = (final["finish__design__instance__count__stdcell"]
                      - final["finish__design__instance__count__class:tap_cell"])
    found["macros"] = final["finish__design__instance__count__macros"]
    route = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route:
        raise Missing("router DRC count not in 5_2_route.json")
    found["drc"] = int(route["detailedroute__route__drc_errors"])
    drc_report = read(reports / "5_route_drc.rpt")
    found["drc_report"] = len(re.findall(r"^\s*violation type", drc_report, re.M | re.I))
    wiring = need(r"\Awiring_faults (\d+)\n?\Z", read(reports / "6_wiring.rpt"), "wiring fault count")
    found["wiring"] = int(wiring.group(1))

    # Constraints the routed design was timed with
    sdc = read(results / "6_final.sdc")
    statements = [part.strip() for line in sdc.splitlines() if not line.lstrip().startswith("#")
                  for part in line.split(";") if part.strip()]
    commands = {statement.split()[0] for statement in statements}
    queries = {query for statement in statements
               for query in re.findall(r"\[\s*([A-Za-z_]\w*)", statement)}
    found["sdc_other"] = sorted((commands - SDC_COMMANDS) | (queries - SDC_QUERIES))

    # Routing, clocks and slack on the routed design
    lines = signoff_lines(read(reports / "6_signoff.rpt"))
    for key in ("nets", "unrouted", "clock", "flops", "reset_pins"):
        if key not in lines:
            raise Missing(f"no '{key}' line in 6_signoff.rpt")
    found["nets"] = int(lines["nets"][0])
    found["unrouted"] = int(lines["unrouted"][0])
    if found["nets"] == 0:
        raise Missing("no signal net counted")
    name, period, propagated = lines["clock"]
    found["clock"] = (name, float(period), propagated == "1")
    for check in CHECKS:
        for corner in CORNERS:
            if f"{check} {corner}" not in lines:
                raise Missing(f"no {check} slack at {corner}")
            count, worst, total = lines[f"{check} {corner}"]
            found[f"{check}_{corner}"] = (int(count), worst, total)

    # Reset pins: each live one timed for recovery and removal at each corner
    found["flops"] = int(lines["flops"][0])
    found["reset_pins"] = int(lines["reset_pins"][0])
    found["reset"] = {}
    for check in RESET_CHECKS:
        for corner in CORNERS:
            key = f"{check} {corner}"
            if found["reset_pins"] and key not in lines:
                raise Missing(f"no {check} line at {corner}")
            if key in lines:
                timed, worst = lines[key]
                found["reset"][f"{check}_{corner}"] = (int(timed), worst)

    # Constraint gaps: the report lists each one and is empty when there is none
    found["gaps"] = read(reports / "6_check_setup.rpt").strip().splitlines()

    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        raise Missing("6_final.gds is missing or empty")

    # Equivalence
    report = json.loads(read(unit_dir / "eq" / "report.json"))
    exit_code = int(read(unit_dir / "eq" / "exit_code").strip())
    found["eq_verdict"] = report.get("verdict", "?")
    found["eq_exit"] = exit_code
    found["eq_wall"] = report.get("resources", {}).get("wall_s")
    return found


def unit_lines(folder, unit, failed):
    try:
        found = figures(folder / unit, unit)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        failed.append(f"{unit}: {error}")
        return [f"{unit:16} missing: {error}"]
    slacks = []
    for check in CHECKS:
        for corner in CORNERS:
            _, worst, total = found[f"{check}_{corner}"]
            slacks.append(f"{float(worst):>8.1f}/{float(total):<8.1f}")
            # A slack that rounds to zero may still print with its sign
            if worst.startswith("-") or total.startswith("-"):
                failed.append(f"{unit}: negative {check} slack at {corner}")
    name, period, propagated = found["clock"]
    if name != CLOCK or period != PERIOD or not propagated:
        failed.append(f"{unit}: clock {name} of {period} ps, propagated {propagated}; "
                      f"{CLOCK} of {PERIOD} ps propagated expected")
    if found["sdc_other"]:
        failed.append(f"{unit}: 6_final.sdc holds {', '.join(found['sdc_other'])}")
    if found["flops"] and not found["reset_pins"]:
        failed.append(f"{unit}: {found['flops']} flops and no reset pin found")
    for key, (timed, worst) in found["reset"].items():
        where = key.replace("_", " at ")
        if timed != found["reset_pins"]:
            failed.append(f"{unit}: {where} times {timed} of {found['reset_pins']} reset pins")
        elif worst.startswith("-"):
            failed.append(f"{unit}: {where} slack {worst}")
    if found["gaps"]:
        failed.append(f"{unit}: constraint gaps in 6_check_setup.rpt, first: {found['gaps'][0].strip()}")
    if found["wiring"]:
        failed.append(f"{unit}: {found['wiring']} wiring faults")
    wall = found["eq_wall"]
    verdict = f"{found['eq_verdict']} {wall:.0f}s" if wall is not None else found["eq_verdict"]
    if found["unrouted"]:
        failed.append(f"{unit}: {found['unrouted']} of {found['nets']} nets unrouted")
    if found["drc"] or found["drc_report"]:
        failed.append(f"{unit}: {max(found['drc'], found['drc_report'])} router DRC violations")
    if found["eq_exit"] != 0 or found["eq_verdict"] != "EQUIVALENT":
        failed.append(f"{unit}: equivalence {found['eq_verdict']} (exit {found['eq_exit']})")
    return [f"{unit:16} {found['synth_cells']:>7} {found['cells']:>7} {found['macros']:>3} "
            f"{found['unrouted']:>8} {found['drc']:>4} {found['reset_pins']:>6} " + " ".join(slacks)
            + f"  {verdict:>22}"]


def main():
    parser = argparse.ArgumentParser(
        description="Print the figures of make pnr; fail on a missing figure, a failed check or a "
                    "unit of a block that was not laid out.")
    parser.add_argument("folder", type=Path)
    for block in ("top", "engine", "acl"):
        parser.add_argument(f"--{block}", nargs="*", default=[], help=f"units of the {block} laid out")
        parser.add_argument(f"--{block}-all", nargs="*", default=[], help=f"every unit of the {block}")
    parser.add_argument("--write", type=Path, help="also write the summary here")
    args = parser.parse_args()
    blocks = (("kt_top", args.top, args.top_all), ("kt_pol_top", args.engine, args.engine_all),
              ("kt_acl_top", args.acl, args.acl_all))
    if not any(every for _, _, every in blocks):
        parser.error("no units given")

    lines = []
    failed = []
    head = (f"{'unit':16} {'synth':>7} {'routed':>7} {'mac':>3} {'unrouted':>8} {'drc':>4} {'resets':>6} "
            + " ".join(f"{c + ' ' + k:>17}" for k in CHECKS for c in CORNERS)
            + f"  {'equivalence':>22}")
    lines.append("cells after synthesis and routed (tap cells left out); slack in ps as WNS/TNS;")
    lines.append("equivalence as verdict and seconds; resets: reset pins, each timed for recovery")
    lines.append("and removal at WC and BC")
    count = 0
    for block, units, every in blocks:
        for unit in every:
            if unit not in units:
                failed.append(f"{unit}: not laid out in this run")
        if not units:
            continue
        lines.append("")
        lines.append(block)
        lines.append(head)
        for unit in units:
            lines.extend(unit_lines(args.folder, unit, failed))
            count += 1
    lines.append("")
    for text in failed:
        lines.append(f"FAIL {text}")
    lines.append(f"pnr summary: {count} units, {len(failed)} failures")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.write:
        args.write.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
