#!/usr/bin/env python3
"""Job scheduler of the checks"""

import argparse
import fcntl
import fnmatch
import os
import resource
import signal
import sys
import time

LOCKS = []
FIELDS = ["name", "target", "slots", "after", "cpu_limit", "wall_limit", "log", "command"]


class Job:
    def __init__(self, fields):
        values = dict(zip(FIELDS, fields))
        self.name = values["name"]
        self.target = values["target"]
        self.slots = int(values["slots"])
        self.after = [] if values["after"] in ("", "-") else values["after"].split(",")
        self.cpu_limit = int(values["cpu_limit"])
        self.wall_limit = int(values["wall_limit"])
        self.log = values["log"]
        self.command = values["command"]
        self.estimate = None
        self.rank = 0.0
        self.needs = []
        self.waits = []
        self.dependents = []
        self.status = None
        self.rc = None
        self.cpus = []
        self.pid = None
        self.start = None
        self.end = None
        self.cpu = 0.0


def read_jobs(paths):
    jobs = []
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, start=1):
                line = line.rstrip("\n")
                if not line or line.startswith("#"):
                    continue
                fields = line.split("\t")
                if len(fields) != len(FIELDS):
                    sys.exit(f"sched: {path}:{number}: {len(fields)} fields, {len(FIELDS)} expected")
                jobs.append(Job(fields))
    names = [job.name for job in jobs]
    if len(set(names)) != len(names):
        doubles = sorted({name for name in names if names.count(name) > 1})
        sys.exit("sched: jobs named twice: " + " ".join(doubles))
    return jobs


def read_times(path):
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not fields[0].startswith("#"):
                    times[fields[0]] = float(fields[1])
    return times


def link(jobs):
    """Resolve the patterns of each job's after field. A pattern that starts with ~ only orders."""
    by_name = {job.name: job for job in jobs}
    for job in jobs:
        for pattern in job.after:
            order_only = pattern.startswith("~")
            pattern = pattern.lstrip("~")
            matches = [by_name[name] for name in fnmatch.filter(by_name, pattern) if name != job.name]
            if not matches:
                sys.exit(f"sched: {job.name} waits on {pattern}, which names no job")
            for other in matches:
                (job.waits if order_only else job.needs).append(other)
                other.dependents.append(job)


def rank(jobs, times, slots):
    """Estimate each job's run time, and rank it by the longest chain of work that follows it."""
    longest = {}
    for job in jobs:
        if job.name in times:
            longest[job.target] = max(longest.get(job.target, 0.0), times[job.name])
    for job in jobs:
        # A job not in the times file gets the longest time of its target, so that it starts early
        processor = times.get(job.name, longest.get(job.target, 60.0))
        job.estimate = processor / job.slots
    done = set()

    def visit(job, path):
        if job.name in done:
            return job.rank
        if job.name in path:
            sys.exit("sched: dependency loop through " + job.name)
        path.add(job.name)
        tail = 0.0
        if job.dependents:
            chain = max(visit(other, path) for other in job.dependents)
            work = sum(other.estimate * other.slots for other in job.dependents) / slots
            tail = max(chain, work)
        path.discard(job.name)
        job.rank = job.estimate + tail
        done.add(job.name)
        return job.rank

    for job in jobs:
        visit(job, set())


def hold_cores(cores, count):
    """Lock up to count cores for this schedule, so that two schedules on one machine use different cores."""
    held = []
    for core in cores:
        if len(held) == count:
            break
        path = os.path.join("/tmp", f"gft-sched-core-{core}.lock")
        try:
            handle = os.open(path, os.O_CREAT | os.O_RDWR, 0o666)
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except OSError:
            continue
        LOCKS.append(handle)
        held.append(core)
    return held


def start(job, cpus, root):
    os.makedirs(os.path.dirname(os.path.abspath(job.log)), exist_ok=True)
    log = open(job.log, "w")

    def confine():
        os.setsid()
        if os.environ.get("SCHED_PIN", "1") != "0":
            try:
                os.sched_setaffinity(0, cpus)
            except OSError as error:
                print(f"sched: cannot bind the job to cores {cpus}: {error}", flush=True)
        if job.cpu_limit > 0:
            resource.setrlimit(resource.RLIMIT_CPU, (job.cpu_limit, job.cpu_limit + 30))

    pid = os.fork()
    if pid == 0:
        try:
            # Run a simulation on as many threads as the job has cores
            os.environ["SCHED_CPUS"] = ",".join(str(cpu) for cpu in cpus)
            os.environ.setdefault("SIM_THREADS", str(len(cpus)))
            os.chdir(root)
            os.dup2(log.fileno(), 1)
            os.dup2(log.fileno(), 2)
            null = os.open(os.devnull, os.O_RDONLY)
            os.dup2(null, 0)
            confine()
            os.execvp("bash", ["bash", "-c", job.command])
        finally:
            os._exit(127)
    log.close()
    job.pid = pid
    job.cpus = cpus
    job.start = time.time()


def kill_group(pid, number):
    try:
        os.killpg(pid, number)
    except (ProcessLookupError, PermissionError):
        pass


def descendants(pid):
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, ValueError, IndexError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found = []
    queue = [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def kill_tree(pid, number):
    """Signal a job's group and every process below it.

    sby starts each solver in a process group of its own, so a solver outlived a job stopped by
    its group alone and went on taking a core.
    """
    below = descendants(pid)
    kill_group(pid, number)
    for other in below:
        try:
            os.kill(other, number)
        except (ProcessLookupError, PermissionError):
            pass


def hit_cpu_limit(job):
    try:
        with open(job.log, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return False
    return "CPU time limit exceeded" in text or "Error 152" in text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("job_files", nargs="+")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or 0))
    parser.add_argument("--times", default="dv/test_times.txt")
    parser.add_argument("--results", required=True)
    args = parser.parse_args()
    root = os.getcwd()

    # Give each slot a core of its own, and the cores that another schedule holds last
    cores = sorted(os.sched_getaffinity(0))
    slots = args.jobs if args.jobs > 0 else len(cores)
    held = hold_cores(cores, slots)
    slot_cpus = (held + [core for core in cores if core not in held])[:slots]
    if len(held) < slots:
        print(f"sched: only {len(held)} of {slots} slots have a core of their own, the rest share one")
    while len(slot_cpus) < slots:
        slot_cpus.append(cores[len(slot_cpus) % len(cores)])

    jobs = read_jobs(args.job_files)
    for job in jobs:
        job.slots = max(1, min(job.slots, slots))
    link(jobs)
    rank(jobs, read_times(args.times), slots)
    pending = sorted(jobs, key=lambda job: -job.rank)
    running = {}
    free = list(range(slots))
    finished = 0
    begin = time.time()
    print(f"sched: {len(jobs)} jobs on {slots} slots, cores {','.join(map(str, sorted(set(slot_cpus))))}, "
          "the longest chains first", flush=True)

    def stop_all(signum, frame):
        for job in running.values():
            kill_tree(job.pid, signal.SIGTERM)
        sys.exit(f"sched: stopped by signal {signum}")

    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    def finish(job, status):
        nonlocal finished
        finished += 1
        job.status = status
        job.end = time.time()
        wall = job.end - (job.start or job.end)
        print(f"sched: [{finished:4d}/{len(jobs)}] {status:<7} {job.name}  {wall:.0f} s, "
              f"{job.cpu:.0f} s of processor time", flush=True)

    while pending or running:
        # Skip a job whose needed job did not pass
        for job in list(pending):
            if any(other.status is not None and other.status != "PASS" for other in job.needs):
                pending.remove(job)
                job.rc = None
                finish(job, "SKIP")

        # Start ready jobs in rank order, and hold the rest behind one that does not fit
        for job in list(pending):
            if any(other.status is None for other in job.needs + job.waits):
                continue
            if job.slots > len(free):
                break
            taken, free = free[:job.slots], free[job.slots:]
            job.taken = taken
            start(job, sorted({slot_cpus[index] for index in taken}), root)
            pending.remove(job)
            running[job.pid] = job

        if not running:
            if pending:
                sys.exit("sched: jobs left that can never start: " + " ".join(job.name for job in pending))
            break

        # Reap finished jobs, and stop one past its wall-clock limit
        pid, wait_status, usage = os.wait4(-1, os.WNOHANG)
        if pid == 0:
            now = time.time()
            for job in running.values():
                if job.wall_limit > 0 and now - job.start > job.wall_limit and not getattr(job, "killed", False):
                    print(f"sched: {job.name} passed its wall-clock limit of {job.wall_limit} s, stopping it",
                          flush=True)
                    job.killed = True
                    kill_tree(job.pid, signal.SIGKILL)
            time.sleep(0.2)
            continue
        job = running.pop(pid, None)
        if job is None:
            continue
        job.cpu = usage.ru_utime + usage.ru_stime
        job.rc = os.waitstatus_to_exitcode(wait_status)
        free = sorted(free + job.taken)

        # End what the job left running in the background
        kill_group(job.pid, signal.SIGKILL)
        if getattr(job, "killed", False):
            status = "TIMEOUT"
        elif job.rc == 0:
            status = "PASS"
        elif hit_cpu_limit(job):
            status = "LIMIT"
        else:
            status = "FAIL"
        finish(job, status)

    # Write every verdict, and the accounting of each target
    total = time.time() - begin
    with open(args.results, "w") as handle:
        handle.write("# name target status rc slots start wall processor\n")
        for job in jobs:
            start_at = (job.start - begin) if job.start else 0.0
            wall = (job.end - job.start) if job.start else 0.0
            rc = "-" if job.rc is None else str(job.rc)
            handle.write(f"{job.name}\t{job.target}\t{job.status}\t{rc}\t{job.slots}\t"
                         f"{start_at:.1f}\t{wall:.1f}\t{job.cpu:.1f}\n")

    print(f"{'target':<10} {'jobs':>5} {'passed':>6} {'other':>6} {'start s':>8} {'end s':>8} {'processor s':>12}")
    for target in dict.fromkeys(job.target for job in jobs):
        members = [job for job in jobs if job.target == target]
        ran = [job for job in members if job.start]
        first = min((job.start - begin for job in ran), default=0.0)
        last = max((job.end - begin for job in ran), default=0.0)
        passed = sum(job.status == "PASS" for job in members)
        processor = sum(job.cpu for job in members)
        print(f"{target:<10} {len(members):>5} {passed:>6} {len(members) - passed:>6} {first:>8.0f} "
              f"{last:>8.0f} {processor:>12.0f}")
    processor = sum(job.cpu for job in jobs)
    print(f"sched: {total:.0f} s, {processor:.0f} s of processor time on {slots} slots "
          f"({100 * processor / max(total * slots, 1):.0f}% busy)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
