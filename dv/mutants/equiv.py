#!/usr/bin/env python3
"""Prove mutants of dv/mutants/equiv.tsv equivalent to the design with the equivalence passes of Yosys.

A row that expects "different" names a mutant that a test kills. Its proof must fail, which shows
that the flow can tell a changed module from the design."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

import run

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "equiv.tsv"
# Every cell type is merged in forward sweeps only. The -fwd option still runs backward sweeps in
# the Yosys release we use, and a backward sweep across the changed line adds an $equiv between two
# different constants that can never be proved.
CELL_TYPES = ["$not", "$pos", "$neg", "$and", "$or", "$xor", "$xnor", "$reduce_and", "$reduce_or",
              "$reduce_xor", "$reduce_xnor", "$reduce_bool", "$shl", "$shr", "$sshl", "$sshr", "$shift",
              "$shiftx", "$lt", "$le", "$eq", "$ne", "$eqx", "$nex", "$ge", "$gt", "$add", "$sub", "$mul",
              "$logic_not", "$logic_and", "$logic_or", "$mux", "$pmux", "$bmux", "$demux", "$bwmux",
              "$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
              "$dffsr", "$dffsre", "$ff", "$dlatch", "$adlatch", "$dlatchsr", "$mem_v2"]
PACKAGES = ["rtl/pkg/kt_pkg.sv"] + sorted(str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/pkg/kt_*_if.sv"))


def proofs():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, top, expect, unpaired, sources = line.split("\t")
            yield {"id": ident, "top": top, "expect": expect, "sources": sources.split(),
                   "unpaired": [] if unpaired == "-" else unpaired.split()}


def expand(sources):
    """File list of a proof, with .f lists opened, in repository paths."""
    files = list(PACKAGES)
    for source in sources:
        if source.endswith(".f"):
            files += [line.strip() for line in (ROOT / source).read_text().splitlines()
                      if line.strip() and not line.startswith("#")]
        else:
            files.append(source)
    return files


def read_design(files, top, name):
    # The front end flattens the top and everything below it into one module. RAMs stay $mem cells,
    # which are merged like other cells and are not modelled by SAT, so an unmerged RAM gives free
    # read data and can only make a proof fail. Case tables that the front end turned into ROMs are
    # mapped to logic, because their generated names differ between gold and gate and never merge.
    return [f"read_slang --allow-toplevel-iface-ports --top {top} {' '.join(files)}",
            f"hierarchy -top {top}",
            "proc",
            "memory -nomap",
            "memory_map -rom-only",
            "opt_clean",
            f"rename {top} {name}",
            f"design -stash {name}"]


def prove(proof, row, work, timeout):
    folder = work / proof["id"]
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "gate").mkdir(parents=True)
    files = expand(proof["sources"])
    if row["path"] not in files:
        return proof, "ERROR", f"{row['path']} is not among the sources", 0.0
    shutil.copytree(ROOT / "rtl", folder / "gate" / "rtl")
    if not run.apply(folder / "gate", row):
        return proof, "ERROR", "line gone", 0.0
    # Signals of the unpaired column get no $equiv. This is meant for a register whose reset value
    # the mutant changes, so that the proof is made on the signals it drives.
    (folder / "unpaired.txt").write_text("".join(name + "\n" for name in proof["unpaired"]))
    gold = [str(ROOT / name) for name in files]
    gate = [str(folder / "gate" / name) for name in files]
    script = read_design(gold, proof["top"], "gold") + read_design(gate, proof["top"], "gate") + [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        f"equiv_make -blacklist {folder / 'unpaired.txt'} gold gate equiv",
        "hierarchy -top equiv",
        # Cells of gold and gate with the same inputs are merged, so an unchanged multiplier is never
        # proved equal to its copy by SAT and only the logic behind the changed line is left to prove.
        f"equiv_struct -icells {' '.join('-fwonly ' + kind for kind in CELL_TYPES)}",
        "opt_clean",
        "equiv_simple -ignore-unknown-cells -seq 2",
        "equiv_induct -ignore-unknown-cells -seq 2",
        "equiv_status -assert"]
    (folder / "equiv.ys").write_text("\n".join(script) + "\n")
    start = time.time()
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(folder / "equiv.log"), str(folder / "equiv.ys")],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return proof, "TIMEOUT", f"no answer within {timeout} s", time.time() - start
    seconds = time.time() - start
    log = (folder / "equiv.log").read_text() if (folder / "equiv.log").exists() else ""
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", log)
    if result.returncode == 0 and "Equivalence successfully proven!" in log and counts:
        return proof, "PROVED", f"{counts[-1][0]} equivalence points", seconds
    if counts:
        return proof, "NOT PROVED", f"{counts[-1][1]} of {int(counts[-1][0]) + int(counts[-1][1])} points unproven", seconds
    error = next((line for line in log.splitlines() if line.startswith("ERROR")), "no result in the log")
    return proof, "ERROR", error, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/mutants/equiv")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if shutil.which("yosys") is None:
        print("missing tool: yosys")
        return 1
    table = {row["id"]: row for row in run.rows()}
    selected = [proof for proof in proofs() if not args.ids or proof["id"] in args.ids]
    missing = [proof["id"] for proof in selected if proof["id"] not in table]
    if missing or not selected:
        print("not in the mutant table: " + " ".join(missing) if missing else "no proof selected")
        return 1
    work = (ROOT / args.work).resolve()
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(prove, proof, table[proof["id"]], work, args.timeout) for proof in selected]
        for job in concurrent.futures.as_completed(jobs):
            proof, verdict, detail, seconds = job.result()
            wanted = {"equivalent": "PROVED", "different": "NOT PROVED"}.get(proof["expect"])
            shown = f"{verdict}, as expected" if verdict == wanted and proof["expect"] == "different" else verdict
            print(f"{proof['id']}  {shown:25s} {proof['top']:18s} {seconds:6.0f} s  {detail}", flush=True)
            if verdict != wanted:
                failed.append(proof["id"])
    equivalent = sum(proof["expect"] == "equivalent" for proof in selected)
    print(f"{len(selected) - len(failed)} of {len(selected)} proofs as expected, {equivalent} of them of equivalence")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
