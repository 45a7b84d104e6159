#!/usr/bin/env python3
# Parallel case runner

import argparse
import os
import re
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

RESULT = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
TAIL_LINES = 15


def make_environment():
    # Drop the parent's job server, which the child cannot reach, and keep its variables
    env = dict(os.environ)
    flags = env.get("MAKEFLAGS", "")
    if flags:
        words, _, variables = flags.partition(" -- ")
        kept = [word for word in words.split() if not word.startswith(("-j", "--jobserver"))]
        env["MAKEFLAGS"] = " ".join(kept) + (f" -- {variables}" if variables else "")
    env.pop("MFLAGS", None)
    return env


def read_jobs(stream):
    # One job a line: name, log and shell command, separated by tabs
    jobs = []
    for number, line in enumerate(stream.read().splitlines(), 1):
        if not line.strip():
            continue
        fields = line.split("\t", 2)
        if len(fields) != 3 or " " in fields[0]:
            raise SystemExit(f"job line {number} is not NAME<tab>LOG<tab>COMMAND: {line}")
        jobs.append({"name": fields[0], "log": Path(fields[1]), "command": fields[2]})
    return jobs


def tail(log, count=TAIL_LINES, pattern=None):
    try:
        lines = log.read_text(errors="replace").splitlines()
    except OSError:
        return ["(no log)"]
    if pattern:
        lines = [line for line in lines if re.search(pattern, line)][:count]
    return [line[:160] for line in lines[-count:]]


def run(job, env, timeout):
    job["log"].parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with job["log"].open("w") as handle:
        try:
            status = subprocess.run(job["command"], shell=True, executable="/bin/bash", env=env,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
    job["seconds"] = round(time.time() - start)
    job["status"] = status
    return job


def cases_of_make_target(job, sub_cases):
    # A target that names its own cases reports them, otherwise it is one case
    text = job["log"].read_text(errors="replace")
    name = job["name"]
    found = re.findall(rf"^  (pass|FAIL)  ({re.escape(name)}/[^\s:]+)", text, re.MULTILINE) if sub_cases else []
    results = RESULT.findall(text)
    problem = None
    if job["status"] is None:
        problem = "timed out"
    elif not results:
        problem = f"no result line, exit {job['status']}"
    elif job["status"] != 0:
        problem = f"exit {job['status']}"
    elif int(results[-1][1]) > 0:
        problem = f"{results[-1][1]} failed"
    cases = [(verdict == "pass", case, "") for verdict, case in found]
    if problem and all(ok for ok, _, _ in cases):
        cases.append((False, name, problem))
    if not cases:
        cases.append((True, name, ""))
    return cases


def cases_of_command(job, properties, require=None, refuse=None):
    # A shell job passes on exit 0 and a log that has what it must, and a failure may name properties
    text = job["log"].read_text(errors="replace")
    problem = None
    if job["status"] is None:
        problem = "timed out"
    elif job["status"] != 0:
        problem = f"exit {job['status']}"
    elif require and not re.search(require, text, re.MULTILINE):
        problem = f"no line matching {require!r}"
    elif refuse and re.search(refuse, text, re.MULTILINE):
        problem = f"a line matches {refuse!r}"
    if not problem:
        return [(True, job["name"], "")]
    names = set()
    if properties:
        for match in re.finditer(properties, text, re.MULTILINE):
            names.add(next((group for group in match.groups() if group), match.group(0)))
    names = sorted(names)
    if names:
        return [(False, f"{job['name']}/{prop}", problem) for prop in names]
    return [(False, job["name"], problem)]


def main():
    parser = argparse.ArgumentParser(description="Run cases in parallel and count them")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, help="wall-clock seconds for one case")
    parser.add_argument("--logs", default="build/logs", help="log folder of make targets")
    parser.add_argument("--make", nargs="+", metavar="TARGET", help="make targets, one case each")
    parser.add_argument("--sub-cases", action="store_true",
                        help="take the cases that a target names as TARGET/NAME")
    parser.add_argument("--properties", help="pattern whose first matched group names a failed property")
    parser.add_argument("--require", help="pattern that the log of a passing shell job must match")
    parser.add_argument("--refuse", help="pattern that the log of a passing shell job must not match")
    parser.add_argument("--errors", default=r"%(Error|Warning)|[Ee]rror|ERROR|FAIL",
                        help="pattern of log lines shown under a failure")
    args = parser.parse_args()

    if args.make:
        jobs = [{"name": target, "log": Path(args.logs) / f"{target}.log",
                 "command": f"make --no-print-directory {target}"} for target in dict.fromkeys(args.make)]
    else:
        jobs = read_jobs(sys.stdin)
    if not jobs:
        print("  FAIL  cases: none given")
        print("0 passed, 1 failed")
        return 1
    env = make_environment()
    lock = threading.Lock()
    passed = failed = 0

    # Report each case as its job ends
    def finish(job):
        nonlocal passed, failed
        if args.make:
            with job["log"].open("a") as handle:
                handle.write(f"{job['name']}: {job['seconds']} s, exit {job['status']}\n")
            cases = cases_of_make_target(job, args.sub_cases)
        else:
            cases = cases_of_command(job, args.properties, args.require, args.refuse)
        with lock:
            for ok, case, problem in cases:
                if ok:
                    passed += 1
                    print(f"  pass  {case} ({job['seconds']} s)", flush=True)
                else:
                    failed += 1
                    print(f"  FAIL  {case}: {problem} ({job['seconds']} s, see {job['log']})", flush=True)
            if not all(ok for ok, _, _ in cases):
                lines = tail(job["log"]) if args.make else tail(job["log"], 5, args.errors)
                for line in lines:
                    print("        " + line, flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [(job["name"], pool.submit(lambda job=job: finish(run(job, env, args.timeout))))
                   for job in jobs]

    # Count a crash of the runner itself against its case
    for name, future in futures:
        if future.exception() is not None:
            failed += 1
            print(f"  FAIL  {name}: runner error {future.exception()!r}", flush=True)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
