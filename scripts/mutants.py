#!/usr/bin/env python3
"""Draw and run one-line RTL faults.

draw: picks lines once with shuf and writes dv/mutants.tsv. Later draws only
add rows. run: applies each row of an enabled unit to a copy of the tree and
runs the row's test there. A row is killed when its test fails or its cycle
watchdog fires. A row that does not build is reported as such and is no kill.
"""

import argparse
import csv
import os
import re
import resource
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants_enabled.txt")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver", "proof"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

sys.path.insert(0, os.path.join(ROOT, "dv", "formal", "eqy"))
import run as proofs  # noqa: E402

CONTROL_WORDS = ("if ", "if(", "state", "valid", "ready", "case", "? ")

# Processor time of each process of a row's test, and the wall-clock time of the whole test
CPU_LIMIT = int(os.environ.get("SIM_CPU_LIMIT", "1800"))
WALL_LIMIT = int(os.environ.get("SIM_WALL_LIMIT", "5400"))


def design_files():
    files = []
    with open(os.path.join(ROOT, "rtl", "gft.f")) as handle:
        for line in handle:
            path = line.strip()
            if not path or path.startswith("#"):
                continue
            if "/common/" in path or "/mem/" in path or "/top/" in path or path.endswith("_pkg.sv"):
                continue
            files.append(path)
    return files


def candidate_lines(path):
    """Lines of logic that an operator can change, outside assertions."""
    result = []
    in_assert = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if stripped.startswith("//") or not stripped:
                continue
            code = text.split("//")[0]
            if pick_fault(text.rstrip("\n")) is not None:
                result.append((path, number, text.rstrip("\n")))
    return result


ASSIGN = re.compile(r"^\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)\s")


def operator_sites(code, old):
    """Positions of an operator in the code, leaving out the assignment itself."""
    start = 0
    match = ASSIGN.match(code)
    if match:
        start = match.end()
    sites = []
    index = code.find(old, start)
    while index >= 0:
        # A nonblocking assignment after a condition is no comparison
        segment = re.split(r"[;)]|\bbegin\b|\belse\b", code[:index])[-1]
        if not (old == "<=" and re.fullmatch(r"\s*[\w.\[\]:+\-' ]+\s*", segment)):
            sites.append(index)
        index = code.find(old, index + 1)
    return sites


def pick_fault(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        sites = operator_sites(code, old)
        if sites:
            index = sites[0]
            return text[:index] + new + text[index + len(old):]
    return None


# Unit test of each design folder, for files without a test of their own name
FOLDER_TESTS = {
    "buf": "buf_path",
    "gate": "gate_engine",
    "time": "timebase",
    "fwd": "fwd_pipe",
    "tx": "egr_sched",
    "regs": "regs",
    "frer": "frer",
}


def test_for(path):
    """The unit test named after the module, else the folder's, else any that reads it."""
    unit_dir = os.path.join(ROOT, "dv", "unit")
    holders = []
    for unit in sorted(os.listdir(unit_dir)):
        file_list = os.path.join(unit_dir, unit, "files.f")
        if not os.path.exists(file_list):
            continue
        with open(file_list) as handle:
            if path in (line.strip() for line in handle):
                holders.append(unit)
    module = os.path.basename(path)[len("gft_"):-len(".sv")]
    folder = path.split("/")[1]
    if module in holders:
        return module
    if FOLDER_TESTS.get(folder) in holders:
        return FOLDER_TESTS[folder]
    return holders[0] if holders else "top/fwd_flood"


def shuf(lines, count, seed):
    """Draw with shuf from a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    out = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in out.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to copies of the RTL\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = [row for row in read_table()]
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    paths = design_files()
    if args.files:
        paths = [path for path in paths if path in args.files]
        missing = sorted(set(args.files) - set(paths))
        if missing:
            sys.exit("mutants: not design files: " + " ".join(missing))
    for path in paths:
        for item in candidate_lines(path):
            if (item[0], str(item[1])) not in taken:
                candidates.append(item)
    control = [c for c in candidates if any(w in c[2] for w in CONTROL_WORDS)]
    data = [c for c in candidates if c not in control]
    keys = {f"{p}:{n}": (p, n, t) for p, n, t in candidates}
    half = args.count // 2
    chosen = shuf([f"{p}:{n}" for p, n, _ in control], half, args.seed)
    chosen += shuf([f"{p}:{n}" for p, n, _ in data], args.count - half, args.seed + "d")
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for key in chosen:
        path, number, text = keys[key]
        new = pick_fault(text)
        kind = "control" if any(w in text for w in CONTROL_WORDS) else "data"
        rows.append({
            "id": f"M{next_id:02d}",
            "file": path,
            "line": str(number),
            "kind": kind,
            "old": text.strip(),
            "new": new.strip(),
            "test": test_for(path),
            "waiver": "",
            "proof": "",
        })
        next_id += 1
    write_table(rows)
    print(f"mutants: table holds {len(rows)} rows")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split()
    for name in files:
        target = os.path.join(destination, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)


def run_row(row):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved, when its text is still unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    # A test may name its build after a colon, as the test list does
    test, _, build = row["test"].partition(":")
    if test.startswith("top/"):
        command = ["make", "-s", "top", "TEST=" + test[4:]]
    else:
        command = ["make", "-s", "unit", "U=" + test]
    if build:
        command.append("CFG=" + build)
    command.append("BUILD_DIR=" + os.path.join(work, "build"))

    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (CPU_LIMIT, CPU_LIMIT + 30))

    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT,
                                preexec_fn=limit)
    except subprocess.TimeoutExpired:
        return "wall-clock time-out, no kill"
    output = result.stdout + result.stderr
    with open(os.path.join(work, "test.log"), "w") as handle:
        handle.write(output)
    tally = re.findall(r"^tb_\w+: (\d+) passed, (\d+) failed$", output, re.M)
    if not re.search(r"^tb_\w+: ", output, re.M):
        return "no build"
    if "CPU time limit exceeded" in output or "Error 152" in output:
        return "processor time limit, no kill"
    if "watchdog" in output:
        return "killed"
    if result.returncode != 0 or (tally and int(tally[-1][1]) > 0):
        return "killed"
    return "survived"


def verdict_path(row_id):
    return os.path.join(ROOT, "build", "mutants", row_id + ".verdict")


def run_one(args):
    """Run one row and leave its verdict for the tally."""
    rows = {row["id"]: row for row in read_table()}
    if args.id not in rows:
        print(f"mutants: no row {args.id}")
        return 1
    row = rows[args.id]
    print(f"mutants: {row['id']} {row['file']}:{row['line']}: {row['old']} -> {row['new']}, test {row['test']}",
          flush=True)
    verdict = run_row(row)
    with open(verdict_path(row["id"]), "w") as handle:
        handle.write(verdict + "\n")
    print(f"mutants: {row['id']} {verdict}")
    return 0


def schedule(selected, jobs):
    """Run one job a row, or hand them to the schedule of make ci; return the verdicts file."""
    folder = os.path.join(ROOT, "build", "mutants")
    os.makedirs(folder, exist_ok=True)
    job_file = os.path.join(folder, "jobs.tsv")
    with open(job_file, "w") as handle:
        for row in selected:
            # The row's own process bounds its test, so a limit it hits is named as no kill
            log = os.path.join(folder, row["id"] + ".log")
            command = f"python3 scripts/mutants.py one {row['id']}"
            handle.write("\t".join([f"mutants/{row['id']}", "mutants", "1", "-", "0", str(WALL_LIMIT + 600),
                                    log, command]) + "\n")
    if os.environ.get("SCHED_PLAN"):
        with open(os.environ["SCHED_PLAN"], "a") as plan, open(job_file) as handle:
            plan.write(handle.read())
        print(f"mutants: {len(selected)} jobs handed to the schedule")
        return None
    if os.environ.get("SCHED_RESULTS"):
        return os.environ["SCHED_RESULTS"]
    results = os.path.join(folder, "jobs.results")
    if os.path.exists(results):
        os.remove(results)
    command = [sys.executable, os.path.join(ROOT, "scripts", "sched.py"), "--results", results, job_file]
    if jobs:
        command += ["--jobs", str(jobs)]
    if subprocess.run(command, cwd=ROOT).returncode != 0:
        print("mutants: the scheduler failed")
    return results


def read_results(path):
    results = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 8 and not line.startswith("#"):
                    results[fields[0]] = fields
    return results


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: no table")
        return 1
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    if args.ids:
        selected = [row for row in rows if row["id"] in args.ids]
        print(f"mutants: {len(selected)} of {len(rows)} rows chosen by id")
    else:
        selected = [row for row in rows if row["test"].partition(":")[0] in enabled]
        print(f"mutants: {len(selected)} of {len(rows)} rows belong to enabled units")
    killed = survived = waived = proved = 0
    if not os.environ.get("SCHED_RESULTS"):
        for row in selected:
            if os.path.exists(verdict_path(row["id"])):
                os.remove(verdict_path(row["id"]))
    results_file = schedule(selected, args.jobs)
    if results_file is None:
        return 0
    results = read_results(results_file)
    verdicts = []
    for row in selected:
        fields = results.get(f"mutants/{row['id']}")
        if fields is None or fields[2] != "PASS" or not os.path.exists(verdict_path(row["id"])):
            status = fields[2] if fields else "MISSING"
            verdicts.append(f"no verdict ({status}), see build/mutants/{row['id']}.log")
            continue
        with open(verdict_path(row["id"])) as handle:
            verdicts.append(handle.read().strip())
    with open(os.path.join(ROOT, "build", "mutants", "times.txt"), "w") as handle:
        for name, fields in sorted(results.items()):
            if fields[1] == "mutants" and fields[2] != "SKIP":
                handle.write(f"{name} {float(fields[7]):.0f}\n")
    for row, verdict in zip(selected, verdicts):
        if verdict == "survived" and row.get("proof"):
            # Accept a survivor only while its recorded proof matches the sources
            if proofs.read_proved().get(row["proof"]) == proofs.job_digest(row["proof"]):
                proved += 1
                verdict = "survived, proved equivalent by eqy job " + row["proof"]
            else:
                survived += 1
                verdict = ("survived, proof " + row["proof"] + " out of date: "
                           "run python3 dv/formal/eqy/run.py " + row["proof"])
        elif verdict == "survived" and row["waiver"]:
            waived += 1
            verdict = "survived, waived: " + row["waiver"]
        elif verdict == "survived":
            survived += 1
        elif verdict == "killed":
            killed += 1
        else:
            survived += 1
        print(f"mutants: {row['id']} {row['file']}:{row['line']} by {row['test']}: {verdict}")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {survived} not killed, "
          f"{waived} waived")
    print(f"{killed + proved + waived} passed, {survived} failed")
    return 0 if survived == 0 and waived <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="greenfield")
    draw_parser.add_argument("--files", nargs="+", help="draw only from these design files")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", nargs="+", help="run only these rows, enabled or not")
    run_parser.add_argument("--jobs", type=int, default=0)
    one_parser = sub.add_parser("one")
    one_parser.add_argument("id")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "one":
        return run_one(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
