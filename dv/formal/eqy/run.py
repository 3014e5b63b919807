#!/usr/bin/env python3
"""Prove a mutated module equivalent to the original with eqy.

Each job names a row of dv/mutants.tsv and an eqy file in this folder. The
row's fault is applied to a copy of its file under build/mutants/eqy, and the
job runs once for every build. A job passes only when eqy ends with PASS for
every build.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
BUILDS = ["GftCfgDefault", "GftCfgSmall", "GftCfgLarge"]

# Job name: the row and the statement that stood just above the faulty line
# when it was drawn. The statement finds the line again when it has moved
# and its text also stands elsewhere in the file.
JOBS = {
    "m16_queue_mgr": {"row": "M16", "above": "pend_class[d] <= refill_class[d];"},
    "m40_classifier": {"row": "M40", "above": "(BankRows <= 64) ? 64 :"},
    "m42_gcl_commit": {"row": "M42", "above": "conv_column = ColumnW'(conv_carry) + "
                       "ColumnW'(base_ns[ChunkW*conv_chunk[1:0]+:ChunkW]);"},
    "m48_gate_engine": {"row": "M48", "above": "assign sh_end_sum = "
                        "{1'b0, sh_t0[ChunkW*sh_chunk[0]+:ChunkW]} -"},
}


PROVED = os.path.join(HERE, "proved.tsv")


def job_digest(name):
    """Digest of the job file and every source it reads, so a proof goes stale with them."""
    with open(os.path.join(HERE, name + ".eqy")) as handle:
        template = handle.read()
    sources = sorted(set(re.findall(r"@ROOT@/(\S+)", template)))
    digest = hashlib.sha256(template.encode())
    for source in sources:
        with open(os.path.join(ROOT, source), "rb") as handle:
            digest.update(source.encode() + b"\0" + handle.read())
    return digest.hexdigest()


def read_proved():
    proved = {}
    if os.path.exists(PROVED):
        with open(PROVED) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, digest = line.split()[:2]
                    proved[name] = digest
    return proved


def record_proof(name):
    proved = read_proved()
    proved[name] = job_digest(name)
    with open(PROVED, "w") as handle:
        handle.write("# Written by dv/formal/eqy/run.py: each job that passed on every build,\n")
        handle.write("# with the digest of its job file and sources at that run\n")
        for job in sorted(proved):
            handle.write(f"{job}\t{proved[job]}\n")


def read_row(row_id):
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        if row["id"] == row_id:
            return row
    sys.exit(f"eqy: row {row_id} is not in the table")


def fault_line(lines, row, above):
    """Index of the row's line: its number, else its unique text, else below the statement."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index, "line number"
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], "unique text"
    anchors = [i for i, text in enumerate(lines) if text.strip() == above]
    if len(anchors) == 1 and anchors[0] + 1 < len(lines) \
            and lines[anchors[0] + 1].strip() == row["old"]:
        return anchors[0] + 1, "statement above"
    sys.exit(f"eqy: line of {row['id']} not found in {row['file']}")


def run_job(name, builds, jobs, new_text):
    job = JOBS[name]
    row = read_row(job["row"])
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    index, how = fault_line(lines, row, job["above"])
    new = new_text if new_text else row["new"]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    print(f"eqy: {name}: {row['id']} at {row['file']}:{index + 1} (found by {how}): {new}")

    with open(os.path.join(HERE, name + ".eqy")) as handle:
        template = handle.read()
    # Prove the builds side by side, sharing the job count between them
    build_jobs = max(1, jobs // len(builds))

    def prove(build):
        work = os.path.join(ROOT, "build", "mutants", "eqy", name, build)
        os.makedirs(work, exist_ok=True)
        gate_file = os.path.join(work, os.path.basename(row["file"]))
        with open(gate_file, "w") as handle:
            handle.writelines(lines)
        config = template.replace("@ROOT@", ROOT).replace("@GATE@", gate_file)
        config = config.replace("@BUILD@", build)
        config_file = os.path.join(work, name + ".eqy")
        with open(config_file, "w") as handle:
            handle.write(config)
        print(f"eqy: {name} {build}: running on {build_jobs} jobs", flush=True)
        log_file = os.path.join(work, "eqy.log")
        with open(log_file, "w") as log:
            result = subprocess.run(["eqy", "-f", "-j", str(build_jobs), config_file], cwd=work,
                                    stdout=log, stderr=subprocess.STDOUT)
        with open(log_file) as log:
            text = log.read()
        passed = result.returncode == 0 and "DONE (PASS, rc=0)" in text
        proved = text.count("Proved equivalence of partition")
        print(f"eqy: {name} {build}: {'PASS' if passed else 'FAIL'}, "
              f"{proved} partitions proved, log {os.path.relpath(log_file, ROOT)}", flush=True)
        return passed

    with concurrent.futures.ThreadPoolExecutor(max_workers=min(jobs, len(builds))) as pool:
        verdicts = list(pool.map(prove, builds))
    failed = verdicts.count(False)
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="*", default=sorted(JOBS))
    parser.add_argument("--build", action="append", choices=BUILDS)
    parser.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--new", help="apply this text instead of the row's, to see the job fail")
    args = parser.parse_args()
    failed = 0
    for name in args.jobs:
        if name not in JOBS:
            sys.exit(f"eqy: no job {name}")
        job_failed = run_job(name, args.build or BUILDS, args.j, args.new)
        if not job_failed and not args.build and not args.new:
            record_proof(name)
            print(f"eqy: {name}: recorded in {os.path.relpath(PROVED, ROOT)}")
        failed += job_failed
    total = len(args.jobs) * len(args.build or BUILDS)
    print(f"eqy: {total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
