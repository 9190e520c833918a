#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test named for it."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COPIED = ["rtl", "dv", "tools", "Makefile"]
# A kill needs evidence that the simulation ran and failed, not that the build broke.
RAN = re.compile(r"^\[sim\] simulation ran$", re.M)
# A test named stem:task is a task of dv/formal/stem.sby, and it kills only with a failed assertion.
FAILED_ASSERTION = re.compile(r"^ +failed assertion ", re.M)
LISTED = re.compile(r"^- Mutant ``(m\d+)`` (is waived|is proved equivalent|survives)")


def known_survivors(path):
    """Survivors named in the known-issues list: "- Mutant ``mNN`` is waived ...", "... is proved
    equivalent ..." or "... survives ..."."""
    found = {}
    for line in path.read_text().splitlines():
        match = LISTED.match(line.strip())
        if match:
            found[match.group(1)] = line.strip()
    return found


def equivalence_proofs():
    """Mutants that dv/mutants/equiv.tsv proves equivalent in make mutants."""
    table = ROOT / "dv" / "mutants" / "equiv.tsv"
    rows = [line.split("\t") for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return {fields[0] for fields in rows if fields[2] == "equivalent"}


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, path, number, kind, operator, test, old, new = line.split("\t")
            yield {"id": ident, "path": path, "line": int(number), "kind": kind, "operator": operator,
                   "test": test, "old": old, "new": new}


def apply(tree, row):
    path = tree / row["path"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate + 1 - row["line"]))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, work, timeout):
    tree = work / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, tree / item)
        else:
            shutil.copy2(source, tree / item)
    if not apply(tree, row):
        return row, "line gone", ""
    formal = ":" in row["test"]
    if formal:
        command = ["python3", "dv/formal/run_formal.py", "--build", "build/formal", "--jobs", "1",
                   "--timeout", str(timeout), row["test"]]
    else:
        command = ["make", "-s", "BUILD_DIR=build", "JOBS=2", f"test-{row['test']}"]
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "no verdict (wall-clock time-out)", ""
    log = result.stdout + result.stderr
    (work / f"{row['id']}.log").write_text(log)
    if result.returncode == 0:
        return row, "survived", log
    if (FAILED_ASSERTION if formal else RAN).search(log):
        return row, "killed", log
    return row, "build error", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    work = (ROOT / args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    selected = [row for row in rows() if not args.ids or row["id"] in args.ids]
    if not selected:
        print("no mutant selected")
        return 1
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, _ in pool.map(lambda row: run(row, work, args.timeout), selected):
            verdicts[row["id"]] = verdict
            print(f"{row['id']}  {verdict:34s} {row['test']:14s} {row['path']}:{row['line']}", flush=True)
    return judge(verdicts, known_survivors(ROOT / "doc" / "known_issues.rst"), equivalence_proofs())


def judge(verdicts, listed, proofs):
    """Every survivor needs its line in the list. One that dv/mutants/equiv.tsv does not prove is
    waived, whatever its line says, and at most two may be, each with a reason."""
    killed = sum(verdict == "killed" for verdict in verdicts.values())
    survivors = sorted(ident for ident, verdict in verdicts.items() if verdict != "killed")
    proved = [ident for ident in survivors if ident in proofs and ident in listed]
    # a build error, a lost line or a time-out gives no verdict, which no waiver covers
    undecided = [ident for ident in survivors if ident not in proofs and verdicts[ident] != "survived"]
    unlisted = [ident for ident in survivors if ident not in listed and ident not in undecided]
    waived = [ident for ident in survivors
              if ident in listed and ident not in proofs and ident not in undecided]
    bare = [ident for ident in waived if not LISTED.sub("", listed[ident]).strip(" .:")]
    for ident in proved:
        print(f"{ident}  {verdicts[ident]}, proved equivalent by dv/mutants/equiv.py")
    for ident in waived:
        print(f"{ident}  {verdicts[ident]}, waived in the known-issues list")
    print(f"{killed} of {len(verdicts)} mutants killed, {len(proved)} proved equivalent, {len(waived)} waived")
    status = 0
    if undecided:
        print("no verdict: " + " ".join(undecided))
        status = 1
    if unlisted:
        print("not killed and not listed: " + " ".join(unlisted))
        status = 1
    if bare:
        print("waived without a reason: " + " ".join(bare))
        status = 1
    if len(waived) > 2:
        print(f"{len(waived)} survivors not proved equivalent, more than the two waivers allowed: "
              + " ".join(waived))
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
