#!/usr/bin/env python3
"""Run named make test targets, print one line each and the closing count."""
import argparse
import pathlib
import re
import subprocess
import sys
import time


def known_failing(path):
    """Tests named in the known-issues list as lines "- Test ``name`` fails ..."."""
    names = {}
    for line in path.read_text().splitlines():
        match = re.match(r"- Test ``([\w-]+)`` fails", line.strip())
        if match:
            names[match.group(1)] = line.strip()
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    log_dir = pathlib.Path(args.build) / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    known = known_failing(pathlib.Path(__file__).resolve().parents[1] / "doc" / "known_issues.rst")
    passed, failed, unexpected = 0, 0, []
    for name in args.tests:
        start = time.time()
        log = log_dir / f"{name}.log"
        with log.open("w") as handle:
            result = subprocess.run(["make", "-s", f"BUILD_DIR={args.build}", f"test-{name}"],
                                    stdout=handle, stderr=subprocess.STDOUT)
        ok = result.returncode == 0
        verdict = "PASS" if ok else ("FAIL (known issue)" if name in known else "FAIL")
        print(f"{verdict:20s} {name:32s} {time.time() - start:7.1f} s  {log}", flush=True)
        if ok:
            passed += 1
        else:
            failed += 1
            if name not in known:
                unexpected.append(name)
    if unexpected:
        print("unexpected failures: " + " ".join(unexpected))
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not args.tests else 0


if __name__ == "__main__":
    sys.exit(main())
