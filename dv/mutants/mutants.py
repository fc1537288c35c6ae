#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests."""
import argparse
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "result"]

# A test target that stops on one of these did not build, so it killed nothing
BUILD_ERROR = re.compile(r"No rule to make target|Killed signal terminated program|"
                         r"internal compiler error|Cannot allocate memory|virtual memory exhausted|"
                         r"fatal error:|collect2: error")

# Unit test that each RTL file's faults are run against
TESTS = [
    (r"kt_pol_join", "test-pol-join"),
    (r"kt_pol_pipe|kt_pol_meter|kt_pol_choose|kt_pol_table", "test-pol-pipe"),
    (r"kt_pol_regs", "test-pol-regs"),
    (r"kt_pol_rate", "test-pol-rate"),
    (r"kt_pol_", "test-pol"),
    (r"kt_acl_walk|kt_acl_match|kt_acl_out", "test-acl-pipe"),
    (r"kt_acl_regs", "test-acl-regs"),
    (r"kt_acl_key", "test-acl-key"),
    (r"kt_acl_", "test-acl"),
    (r"kt_apb_completer", "test-apb"),
    (r"kt_rx_ext_walk|kt_rx_key", "test-parser-acl"),
    (r"kt_rx_|kt_meta_fifo", "test-parser"),
    (r"kt_flow_|kt_update_pipe", "test-pipe"),
    (r"kt_feature_alu|kt_recip|kt_mul", "test-alu"),
    (r"kt_entropy", "test-entropy"),
    (r"kt_tree", "test-tree"),
    (r"kt_regs", "test-regs"),
    (r".", "test-top"),
]

# Fixed operator list, in the order they are tried
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<=\s)-(?![-:>])", "+"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"\^", "|"),
]

# A line is control logic when one of its signal names has one of these words
CONTROL_WORDS = {
    "valid", "ready", "push", "pop", "credit", "credits", "state", "busy", "phase", "issue",
    "we", "en", "ptr", "level", "cnt", "count", "full", "empty", "done", "hit", "miss", "evict",
    "flush", "age", "aging", "first", "last", "commit", "bank", "err", "owed", "grant", "sweep",
    "rst", "run", "pend", "fire", "sel", "active", "req", "busy", "avail", "inflight", "stall"}
KEYWORDS = {"if", "else", "begin", "end", "assign", "case", "default", "for", "int", "unsigned",
            "logic", "return", "signed", "unique", "priority"}


def identifiers(text):
    return [t for t in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", re.sub(r"\d+'[bdh][0-9a-fA-F_]+", "", text))
            if t not in KEYWORDS]


def is_control(text):
    return any(word in CONTROL_WORDS for name in identifiers(text) for word in name.lower().split("_"))


def test_for(path):
    base = os.path.basename(path)
    for pattern, target in TESTS:
        if re.search(pattern, base):
            return target
    return "test-top"


def code_part(line):
    """Text after the assignment, without the comment."""
    text = line.split("//")[0]
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    return (match.end() if match else 0), text


def sites(line):
    start, text = code_part(line)
    found = []
    for index, (pattern, repl) in enumerate(OPERATORS):
        for match in re.finditer(pattern, text[start:]):
            found.append((index, start + match.start(), start + match.end(), repl))
    return found


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            lines = handle.read().split("\n")
        depth = 0  # open parentheses of an assertion or cover macro
        for number, line in enumerate(lines, 1):
            stripped = line.strip()
            code = line.split("//")[0]
            if depth or re.match(r"`KT_(ASSERT|ASSUME|COVER)", stripped):
                depth += code.count("(") - code.count(")")
                continue
            names = identifiers(code_part(line)[1])
            if (not stripped or stripped.startswith("//") or stripped.startswith("`")
                    or stripped.startswith("for ") or stripped.startswith("for(")
                    or stripped.startswith(".") or "$error" in stripped
                    or not any(n[0].islower() for n in names)
                    or re.match(r"(input|output|logic|localparam|parameter|typedef|import|"
                                r"module|endmodule|function|task|genvar|[a-z_]+_t\s)", stripped)
                    or "KT_ASSERT" in stripped or "KT_COVER" in stripped):
                continue
            if sites(line):
                kind = "control" if is_control(code_part(line)[1]) else "data"
                rows.append((os.path.relpath(path, ROOT), number, kind))
    return rows


def shuf(items, count, seed):
    """Draw with shuf, seeded so the draw can be repeated."""
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), "kt_mutant_seed")
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    text = "\n".join(f"{path}:{number}" for path, number, _ in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [line for line in out.split("\n") if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
        handle.write("# the RTL, never to the product. Generated by dv/mutants/mutants.py draw.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    files = [os.path.join(ROOT, "rtl", f) for f in args.files]
    pool = [c for c in candidates(files) if (c[0], str(c[1])) not in taken]
    rng = random.Random(args.seed)
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    counts = {"control": args.count // 2, "data": args.count // 2}
    if args.control is not None:
        counts = {"control": args.control, "data": args.count - args.control}
    for kind in ("control", "data"):
        chosen = shuf([c for c in pool if c[2] == kind], counts[kind], f"{args.seed}-{kind}")
        for item in chosen:
            path, number = item.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                line = handle.read().split("\n")[int(number) - 1]
            _, begin, end, repl = rng.choice(sites(line))
            new = line[:begin] + repl + line[end:]
            rows.append(dict(id=next_id, file=path, line=number, kind=kind, old=line.strip(),
                             new=new.strip(), test=test_for(path), result="not run"))
            next_id += 1
    write_table(rows)


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Compare with spacing collapsed, so reformatting alone does not lose a line
    squash = lambda text: re.sub(r"\s+", " ", text.strip())
    matches = [i for i, l in enumerate(lines) if squash(l) == squash(row["old"])]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, args):
    tree = os.path.join(args.build, f"m{int(row['id']):02d}")
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build"))
    if not apply(row, tree):
        return row, "line gone"
    make = ["make", "-s", "-C", tree, f"BUILD={tree}/build", "TOP_JOBS=2"] + args.make_vars
    lint = subprocess.run(make + ["lint-compile"], capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build"
    # The test runs in a session of its own, so that a time-out ends every
    # process of its recipe and not make alone
    test = subprocess.Popen(make + [row["test"]], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        output, _ = test.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.communicate()
        return row, "time-out"
    with open(os.path.join(args.build, f"m{int(row['id']):02d}.log"), "w") as log:
        log.write(output)
    if test.returncode == 0:
        return row, "survived"
    if BUILD_ERROR.search(output):
        return row, "build error"
    shutil.rmtree(tree, ignore_errors=True)
    return row, "killed"


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = read_table()
    selected = [r for r in rows if not args.ids or r["id"] in args.ids]
    selected = [r for r in selected if not args.tests or r["test"] in args.tests]
    with ThreadPoolExecutor(max_workers=args.workers) as pool:
        results = list(pool.map(lambda r: run_one(r, args), selected))
    killed = 0
    for row, result in results:
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {result}")
        killed += result == "killed"
        row["result"] = result
    if args.record:
        write_table(rows)
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--seed", default="kithairon")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--control", type=int, help="rows of control logic among them, to replace rows"
                        " whose lines are gone; half by default")
    p_draw.add_argument("files", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("--build", required=True)
    p_run.add_argument("--ids", nargs="*")
    p_run.add_argument("--tests", nargs="*")
    p_run.add_argument("--workers", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    p_run.add_argument("--timeout", type=int, default=1200)
    p_run.add_argument("--record", action="store_true", help="write the results into the table")
    p_run.add_argument("--make-var", dest="make_vars", action="append", default=[],
                       help="VAR=value passed to make")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
