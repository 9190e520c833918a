#!/usr/bin/env python3
"""Run named make test targets side by side, print one line each and the closing count."""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]


def known_failing(path):
    """Tests named in the known-issues list as lines "- Test ``name`` fails ..."."""
    names = {}
    for line in path.read_text().splitlines():
        match = re.match(r"- Test ``([\w-]+)`` fails", line.strip())
        if match:
            names[match.group(1)] = line.strip()
    return names


def build_dirs(name, build):
    """Verilator output folders a test writes, so that tests sharing one are not run at once."""
    dry = subprocess.run(["make", "-n", "-s", f"BUILD_DIR={build}", f"test-{name}"], cwd=ROOT,
                         capture_output=True, text=True).stdout
    return sorted(set(re.findall(r"(?:-Mdir|fourstate_run.sh)\s+(\S+)", dry))) or [name]


def run(name, build, log_dir, held):
    start = time.time()
    log = log_dir / f"{name}.log"
    for lock in held:
        lock.acquire()
    try:
        with log.open("w") as handle:
            process = subprocess.Popen(["make", "-s", f"BUILD_DIR={build}", f"test-{name}"], cwd=ROOT,
                                       stdout=handle, stderr=subprocess.STDOUT)
            # wait4 gives the CPU time of the test's own process tree, which the pool's threads share
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        for lock in reversed(held):
            lock.release()
    return name, process.returncode == 0, time.time() - start, usage.ru_utime + usage.ru_stime, log


def ordered(tests, first):
    """The tests named in first start first, in that order, and the rest follow as given."""
    early = [name for name in first if name in tests]
    return early + [name for name in tests if name not in early]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--first", default="", help="tests to start first, longest first")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    tests = ordered(args.tests, args.first.split())
    build = pathlib.Path(args.build).resolve()
    log_dir = build / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    known = known_failing(ROOT / "doc" / "known_issues.rst")
    passed, failed, unexpected = 0, 0, []
    locks = collections.defaultdict(threading.Lock)
    with concurrent.futures.ThreadPoolExecutor(max_workers=8) as pool:
        keys = dict(zip(tests, pool.map(lambda name: build_dirs(name, build), tests)))
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, name, build, log_dir, [locks[key] for key in keys[name]])
                   for name in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, cpu, log = future.result()
            verdict = "PASS" if ok else ("FAIL (known issue)" if name in known else "FAIL")
            print(f"{verdict:20s} {name:32s} {seconds:7.1f} s {cpu:7.1f} s CPU  {log}", flush=True)
            if ok:
                passed += 1
            else:
                failed += 1
                if name not in known:
                    unexpected.append(name)
    if unexpected:
        print("unexpected failures: " + " ".join(sorted(unexpected)))
    print(f"{len(tests)} tests in {time.time() - start:.0f} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
