#!/usr/bin/env python3
"""Run SymbiYosys proofs, print one line each and the closing count."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

FORMAL_DIR = pathlib.Path(__file__).resolve().parent


def known_failing(path):
    """Proofs named in the known-issues list as lines "- Proof ``name`` fails ..."."""
    names = set()
    if not path.exists():
        return names
    for line in path.read_text().splitlines():
        match = re.match(r"- Proof ``([\w-]+)`` fails", line.strip())
        if match:
            names.add(match.group(1))
    return names


def run(spec, build, timeout):
    sby_name, _, task = spec.partition(":")
    name = f"{sby_name}_{task}" if task else sby_name
    workdir = build / name
    command = ["sby", "-f", "-d", str(workdir), str(FORMAL_DIR / f"{sby_name}.sby")] + ([task] if task else [])
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    build.mkdir(parents=True, exist_ok=True)
    log = build / f"{name}.log"
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=FORMAL_DIR, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            returncode = None
    status = "TIMEOUT"
    if returncode is not None:
        status_file = workdir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    notes = []
    for line in log.read_text().splitlines():
        match = re.search(r"summary: +(engine_\d+ \(.*\) returned .*|failed assertion .*|reached cover .*)", line)
        if match:
            notes.append(re.sub(r" at \S+", "", match.group(1)))
    return name, returncode, status, time.time() - start, log, notes, bound(workdir)


def bound(workdir):
    """The depth of a bounded proof, from the task's own configuration, or None for an unbounded one."""
    config = workdir / "config.sby"
    if not config.exists():
        return None
    options = dict(line.split(None, 1) for line in config.read_text().splitlines()
                   if re.match(r"^(mode|depth)\s", line))
    if options.get("mode", "").strip() != "bmc":
        return None
    return int(options.get("depth", "20"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("proofs", nargs="*", help="sby file stem, or stem:task")
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("missing tool: sby")
        return 1
    known = known_failing(FORMAL_DIR.parents[1] / "doc" / "known_issues.rst")
    build = pathlib.Path(args.build).resolve()
    passed, failed, unexpected = 0, 0, []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, spec, build, args.timeout) for spec in args.proofs]
        for future in concurrent.futures.as_completed(futures):
            name, returncode, status, seconds, log, notes, depth = future.result()
            # a run that exits cleanly without an engine verdict in its log proves nothing
            ok = returncode == 0 and any(" returned " in note for note in notes)
            # a known issue counts only when the proof ran and found its counterexample
            if ok:
                verdict = "PASS"
            elif name in known and status == "FAIL":
                verdict = "FAIL (known issue)"
            else:
                verdict = "FAIL"
            shown = f"{status}, expected" if ok and status == "FAIL" else status
            if returncode == 0 and not ok:
                shown = f"{status}, no engine verdict"
            if depth is not None and status == "PASS":
                shown = f"PASS to depth {depth}"
            print(f"{verdict:20s} {name:28s} {shown:18s} {seconds:7.1f} s  {log}", flush=True)
            for note in notes:
                print(f"{'':20s}   {note}")
            if ok:
                passed += 1
            else:
                failed += 1
                if verdict == "FAIL":
                    unexpected.append(name)
    if unexpected:
        print("unexpected failures: " + " ".join(sorted(unexpected)))
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not args.proofs else 0


if __name__ == "__main__":
    sys.exit(main())
