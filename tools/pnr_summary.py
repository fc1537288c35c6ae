#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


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

    # Routing and slack on the routed design
    signoff = read(reports / "6_signoff.rpt")
    found["nets"] = int(need(r"^nets (\d+)$", signoff, "net count").group(1))
    found["unrouted"] = int(need(r"^unrouted (\d+)$", signoff, "unrouted net count").group(1))
    for check in CHECKS:
        for corner in CORNERS:
            line = need(rf"^{check} {corner} endpoints (\d+) wns (\S+) tns (\S+)$", signoff,
                        f"{check} slack at {corner}")
            found[f"{check}_{corner}"] = (int(line.group(1)), float(line.group(2)),
                                          float(line.group(3)))
    if not (results / "6_final.gds").is_file():
        raise Missing("6_final.gds is missing")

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
            slacks.append(f"{worst:>8.1f}/{total:<8.1f}")
            if worst < 0 or total < 0:
                failed.append(f"{unit}: negative {check} slack at {corner}")
    wall = found["eq_wall"]
    verdict = f"{found['eq_verdict']} {wall:.0f}s" if wall is not None else found["eq_verdict"]
    if found["unrouted"]:
        failed.append(f"{unit}: {found['unrouted']} of {found['nets']} nets unrouted")
    if found["drc"] or found["drc_report"]:
        failed.append(f"{unit}: {max(found['drc'], found['drc_report'])} router DRC violations")
    if found["eq_exit"] != 0 or found["eq_verdict"] != "EQUIVALENT":
        failed.append(f"{unit}: equivalence {found['eq_verdict']} (exit {found['eq_exit']})")
    return [f"{unit:16} {found['synth_cells']:>7} {found['cells']:>7} {found['macros']:>3} "
            f"{found['unrouted']:>8} {found['drc']:>4} " + " ".join(slacks) + f"  {verdict:>22}"]


def main():
    parser = argparse.ArgumentParser(
        description="Print the figures of make pnr; fail on a missing figure or a failed check.")
    parser.add_argument("folder", type=Path)
    parser.add_argument("units", nargs="*", help="units of kt_top")
    parser.add_argument("--engine", nargs="*", default=[], help="units of kt_pol_top")
    parser.add_argument("--write", type=Path, help="also write the summary here")
    args = parser.parse_args()
    if not args.units and not args.engine:
        parser.error("no units given")

    lines = []
    failed = []
    head = (f"{'unit':16} {'synth':>7} {'routed':>7} {'mac':>3} {'unrouted':>8} {'drc':>4} "
            + " ".join(f"{c + ' ' + k:>17}" for k in CHECKS for c in CORNERS)
            + f"  {'equivalence':>22}")
    lines.append("cells after synthesis and routed (tap cells left out); slack in ps as WNS/TNS;")
    lines.append("equivalence as verdict and seconds")
    for block, units in (("kt_top", args.units), ("kt_pol_top", args.engine)):
        if not units:
            continue
        lines.append("")
        lines.append(block)
        lines.append(head)
        for unit in units:
            lines.extend(unit_lines(args.folder, unit, failed))
    lines.append("")
    for text in failed:
        lines.append(f"FAIL {text}")
    count = len(args.units) + len(args.engine)
    lines.append(f"pnr summary: {count} units, {len(failed)} failures")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.write:
        args.write.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
