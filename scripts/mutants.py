#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

TABLE = os.environ.get("MDN_MUTANT_TABLE", "dv/mutants/mutants.tsv")
HEADER = (
    "# These are deliberate test bugs. Each row is a one-line fault that is planted in a copy\n"
    "# of the RTL, never in the product, to show that the named test fails on it.\n"
    "# Rows are drawn once by scripts/mutants.py draw and only ever added.\n"
    "# id\tunit\tkind\tfile\tline\told\tnew\ttest\twaiver\n"
)

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("~", ""),
    ("(!", "("),
]

CONTROL_HINTS = ("if (", "case", "==", "!=", "&&", "||", " < ", " > ", " >= ",
                 "valid", "ready", "state", "_en", "?")


def mutate(text):
    for old, new in OPERATORS:
        if old == "(!" and "(!=" in text:
            continue
        if old in text:
            return text.replace(old, new, 1)
    return None


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, start=1):
                body = line.rstrip("\n")
                code = body.strip()
                if not code or code.startswith("//") or code.startswith("/*"):
                    continue
                if code.startswith(("input", "output", "logic", "localparam", "parameter", "import")):
                    continue
                if mutate(body) is None:
                    continue
                kind = "control" if any(h in body for h in CONTROL_HINTS) else "data"
                rows.append((path, number, kind, body))
    return rows


def shuf_pick(items, count, seed_name):
    if count == 0 or not items:
        return []
    seed_file = os.path.join("build", "mutants", "seed_" + seed_name)
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write((seed_name + "\n").encode() * 65536)
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + seed_file],
                            input=lines, capture_output=True, text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 8:
                sys.exit("mutants: unparsed table line: " + line)
            fields += [""] * (9 - len(fields))
            rows.append(fields)
    return rows


def draw(args):
    rows = read_table()
    if any(row[1] == args.unit for row in rows):
        sys.exit("mutants: unit %s already drawn" % args.unit)
    taken = {(row[3], row[4]) for row in rows}
    pool = [row for row in candidates(args.files) if (row[0], str(row[1])) not in taken]
    control = [row for row in pool if row[2] == "control"]
    data = [row for row in pool if row[2] == "data"]
    control_count = (args.count + 1) // 2
    picked = shuf_pick(control, control_count, args.unit + "-control")
    picked += shuf_pick(data, args.count - len(picked), args.unit + "-data")
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
        for path, number, kind, body in picked:
            handle.write("\t".join(["M%02d" % next_id, args.unit, kind, path, str(number),
                                    body, mutate(body), args.test, ""]) + "\n")
            next_id += 1
    print("mutants: drew %d rows for %s" % (len(picked), args.unit))


def run_row(row, timeout):
    ident, unit, kind, path, number, old, new, test, waiver = row
    work = os.path.join("build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "scripts", "include", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        elif os.path.exists(item):
            shutil.copy(item, work)
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        return "line gone, row is stale"
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    if waiver == "eqy":
        return prove_equivalent(work, path)
    test_dir = "dv/unit/" + test if os.path.isdir("dv/unit/" + test) else "dv/top/" + test
    try:
        result = subprocess.run(["dv/run_test.sh", test_dir, "build/run"], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
        output = result.stdout
    except subprocess.TimeoutExpired:
        return "no kill (wall-clock time-out)"
    if "(build)" in output:
        return "no kill (build error)"
    if "FAIL" in output:
        return "killed"
    return "survived"


def prove_equivalent(work, path):
    # a survivor marked eqy is equivalent only if eqy proves the mutated module equal to the original
    with open(path) as handle:
        module = next(line.split()[1] for line in handle if line.startswith("module "))
    sources = subprocess.run(["scripts/rtl_files.sh"], capture_output=True, text=True,
                             check=True).stdout.split()
    original = os.path.abspath(path)
    gate = [os.path.abspath(os.path.join(work, path)) if item == original else item
            for item in sources]
    with open(os.path.join(work, "equiv.eqy"), "w") as handle:
        for side, files in (("gold", sources), ("gate", gate)):
            handle.write("[%s]\nread_slang --unroll-limit=1000000 %s --top %s\nprep -top %s\n\n"
                         % (side, " ".join(files), module, module))
        handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True)
    if "DONE (PASS" in result.stdout:
        return "equivalent (eqy)"
    return "survived (eqy did not prove equivalence)"


def run(args):
    rows = read_table()
    if not rows:
        sys.exit("mutants: the table is empty")
    if args.only:
        rows = [row for row in rows if row[0] in args.only.split(",")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, args.timeout), rows))
    survivors = 0
    for row, verdict in zip(rows, verdicts):
        waiver = row[8]
        if verdict not in ("killed", "equivalent (eqy)"):
            if waiver and waiver != "eqy":
                verdict += ", waived: " + waiver
            else:
                survivors += 1
        print("%s %s %s %s:%s -> %s" % (row[0], row[1], row[2], row[3], row[4], verdict))
    print("mutants: %d rows, %d not killed without a waiver" % (len(rows), survivors))
    sys.exit(1 if survivors else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
