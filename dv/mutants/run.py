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


def known_survivors(path):
    """Survivors named in the known-issues list: "- Mutant ``mNN`` is waived: ...", "... is proved
    equivalent: ..." or "... survives: ..."."""
    found = {"is waived": {}, "is proved equivalent": {}, "survives": {}}
    for line in path.read_text().splitlines():
        match = re.match(r"- Mutant ``(m\d+)`` (is waived|is proved equivalent|survives)", line.strip())
        if match:
            found[match.group(2)][match.group(1)] = line.strip()
    return found["is waived"], found["is proved equivalent"], found["survives"]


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
    waived, proved, open_rows = known_survivors(ROOT / "doc" / "known_issues.rst")
    # a proof claimed in the list counts only if make mutants runs it
    proved = {ident: line for ident, line in proved.items() if ident in equivalence_proofs()}
    killed = sum(verdict == "killed" for verdict in verdicts.values())
    unexplained = [ident for ident, verdict in verdicts.items()
                   if verdict != "killed" and ident not in waived and ident not in proved and ident not in open_rows]
    for ident, verdict in sorted(verdicts.items()):
        if verdict != "killed" and ident in waived:
            print(f"{ident}  {verdict}, waived in the known-issues list")
        elif verdict != "killed" and ident in proved:
            print(f"{ident}  {verdict}, proved equivalent by dv/mutants/equiv.py")
        elif verdict != "killed" and ident in open_rows:
            print(f"{ident}  {verdict}, listed as a known issue")
    print(f"{killed} of {len(verdicts)} mutants killed")
    if len(waived) > 2:
        print(f"{len(waived)} mutants waived, more than the two allowed")
        return 1
    if unexplained:
        print("not killed and not listed: " + " ".join(sorted(unexplained)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
