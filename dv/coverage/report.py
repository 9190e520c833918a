#!/usr/bin/env python3
"""Merge the coverage data of make coverage, print line, branch and cover-point figures and check them."""
import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import known_failing  # noqa: E402

CHECKER_GLOBS = ("rtl/*/*_chk.sv", "dv/tb/*_chk.sv")
COVER_RE = re.compile(r"\bcover\s+(property|sequence)\b")
LABEL_RE = re.compile(r"(\w+)\s*:\s*(cover\b.*)?$")
EXCLUSION_RE = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+`([^`]+)`(?:\s+`([^`]+)`)?\s+([^`\s].*)$")


def parse_records(path):
    """Yield (keys, count) for every point of a data file; any other line is an error."""
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = match.group(1).split("\x01")[1:]
        keys = dict(field.split("\x02", 1) for field in fields)
        yield keys, int(match.group(2))


def source_lines(keys):
    lines = set()
    for part in keys.get("S", keys["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return str(path)
    return str(pathlib.PurePosixPath(*path.parts))


def is_design(name):
    return name.startswith("rtl/") and not re.search(r"_(chk|binds)\.sv$", name)


def unit_of(name):
    return name.split("/")[1]


def ranges(numbers):
    numbers = sorted(numbers)
    spans, start = [], None
    for index, value in enumerate(numbers):
        if start is None:
            start = value
        if index + 1 == len(numbers) or numbers[index + 1] != value + 1:
            spans.append(str(start) if start == value else f"{start}-{value}")
            start = None
    return ",".join(spans)


def known_cover_points(path):
    """Cover points named in the known-issues list as lines "- Cover point ``label`` is missed ..."."""
    return {match.group(1) for match in re.finditer(r"^- Cover point ``(\w+)`` is missed", path.read_text(), re.M)}


def plan_cover_points():
    """Every cover statement of the checkers as (file, line, label)."""
    points = []
    for pattern in CHECKER_GLOBS:
        for path in sorted(ROOT.glob(pattern)):
            text = [line.split("//")[0] for line in path.read_text().splitlines()]
            for index, line in enumerate(text):
                if not COVER_RE.search(line):
                    continue
                label = "(unlabelled)"
                before = line[:COVER_RE.search(line).start()]
                match = LABEL_RE.search(before.strip()) if before.strip() else None
                if match is None:
                    previous = index - 1
                    while previous >= 0 and not text[previous].strip():
                        previous -= 1
                    if previous >= 0:
                        match = LABEL_RE.fullmatch(text[previous].strip())
                if match:
                    label = match.group(1)
                points.append((str(path.relative_to(ROOT)), index + 1, label))
    return points


def read_exclusions(path, problems):
    """Exclusions as (file, first, last, reason). Each names the text of its first line, and of its
    last line for a range, so that an exclusion left behind by an edit of its file fails."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = EXCLUSION_RE.match(line.strip())
        if not match:
            problems.append(f"{path.name}:{number}: not 'file:first[-last] `first line` [`last line`] reason'")
            continue
        name, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        source = ROOT / name
        if not source.is_file():
            problems.append(f"{path.name}:{number}: {name} does not exist")
            continue
        text = [item.strip() for item in source.read_text().splitlines()]
        if (last != first) != bool(match.group(5)):
            problems.append(f"{path.name}:{number}: a range names the text of its first and last lines, "
                            "a single line only its own")
            continue
        anchors = [(first, match.group(4))] + ([(last, match.group(5))] if match.group(5) else [])
        stale = [(line_number, want) for line_number, want in anchors
                 if line_number > len(text) or text[line_number - 1] != want]
        for line_number, want in stale:
            found = text[line_number - 1] if line_number <= len(text) else "past the end"
            problems.append(f"{path.name}:{number}: {name}:{line_number} reads `{found}`, not `{want}`")
        if not stale:
            entries.append((name, first, last, match.group(6)))
    return entries


def check_runs(args, problems, notes):
    known = known_failing(ROOT / "doc" / "known_issues.rst")
    no_data = set(args.no_data.split())
    files = []
    for test in args.tests:
        folder = args.dir / "data" / test
        status_file = folder / "status"
        if not status_file.is_file():
            problems.append(f"{test}: no status, the test was not run")
            continue
        status = int(status_file.read_text().strip() or "1")
        runs = sorted(folder.glob("run.*"))
        written = [run for run in runs if run.stat().st_size > 0]
        if status != 0 and test in known:
            notes.append(f"{test}: failed, known issue ({len(written)} of {len(runs)} runs wrote data)")
        elif status != 0:
            problems.append(f"{test}: failed, see {folder / 'test.log'}")
        elif test in no_data:
            notes.append(f"{test}: passed, writes no coverage data ({len(runs)} runs)")
        elif not written:
            problems.append(f"{test}: passed but wrote no coverage data")
        elif len(written) < len(runs):
            problems.append(f"{test}: {len(runs) - len(written)} of {len(runs)} runs wrote no coverage data")
        for run in written:
            if not run.read_text(encoding="latin-1").startswith("# SystemC::Coverage"):
                problems.append(f"{run}: not a coverage data file")
            else:
                files.append(run)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--no-data", default="")
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    problems, notes = [], []

    # MERGE
    if shutil.which(args.tool) is None:
        problems.append(f"missing tool: {args.tool}")
        return finish(args, [], problems, notes, [])
    files = check_runs(args, problems, notes)
    merged = args.dir / "merged.dat"
    merged.unlink(missing_ok=True)
    if not files:
        problems.append("no coverage data to merge")
        return finish(args, [], problems, notes, [])
    subprocess.run([args.tool, "--write", str(merged)] + [str(name) for name in files], check=True)
    subprocess.run([args.tool, "--annotate", str(args.dir / "annotated"), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # POINTS
    line_hits = {}
    branch_hits = collections.Counter()
    user_hits = collections.Counter()
    for keys, count in parse_records(merged):
        name = relative(keys["f"])
        kind = keys.get("t", keys.get("page", "").split("/")[0].removeprefix("v_"))
        if kind == "user":
            user_hits[(name, int(keys["l"]))] += count
            continue
        if kind not in ("line", "branch") or not is_design(name):
            continue
        for line in source_lines(keys):
            line_hits[(name, line)] = max(line_hits.get((name, line), 0), count)
        if kind == "branch":
            branch_hits[(name, int(keys["l"]), keys["n"], keys.get("o", ""))] += count

    # FILES WITHOUT POINTS
    # Only procedural code carries line points, so a file of continuous assignments has none.
    counted = {name for name, _ in line_hits}
    without_code = []
    for path in sorted(ROOT.glob("rtl/*/*.sv")):
        name = str(path.relative_to(ROOT))
        if not is_design(name) or name in counted:
            continue
        if re.search(r"\balways(_ff|_comb|_latch)?\b", path.read_text()):
            problems.append(f"{name}: no coverage point, not elaborated by any test")
        else:
            without_code.append(pathlib.PurePosixPath(name).name)
    if without_code:
        notes.append("no procedural code, so no coverage point: " + " ".join(without_code))

    # EXCLUSIONS
    exclusions = read_exclusions(args.exclusions, problems) if args.exclusions.is_file() else []
    if not args.exclusions.is_file():
        problems.append(f"{args.exclusions}: missing")
    report = ["excluded"]
    for name, first, last, reason in exclusions:
        removed = [key for key in line_hits if key[0] == name and first <= key[1] <= last]
        removed_branches = [key for key in branch_hits if key[0] == name and first <= key[1] <= last]
        if not removed and not removed_branches:
            problems.append(f"exclusion {name}:{first}-{last} matches no coverage point")
        for key in removed:
            del line_hits[key]
        for key in removed_branches:
            del branch_hits[key]
        span = f"{name}:{first}" + (f"-{last}" if last != first else "")
        report.append(f"  {span}  {len(removed)} lines, {len(removed_branches)} branches  {reason}")

    # FIGURES
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        units[unit_of(name)][0] += count > 0
        units[unit_of(name)][1] += 1
    for (name, *_), count in branch_hits.items():
        units[unit_of(name)][2] += count > 0
        units[unit_of(name)][3] += 1
    report.append("")
    report.append(f"{'unit':12s} {'lines':>15s} {'branches':>15s}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        totals = [total + figure for total, figure in zip(totals, figures)]
        report.append(f"{unit:12s} {figure_text(*figures[:2])} {figure_text(*figures[2:])}")
    report.append(f"{'total':12s} {figure_text(*totals[:2])} {figure_text(*totals[2:])}")
    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if total == 0 or 100.0 * hit / total < args.min:
            problems.append(f"{kind} coverage of the RTL {percent(hit, total)} is below {args.min:g}%")

    # COVER POINTS
    plan = plan_cover_points()
    known_points = known_cover_points(ROOT / "doc" / "known_issues.rst")
    hit = sum(user_hits.get((name, line), 0) > 0 for name, line, _ in plan)
    report.append("")
    report.append(f"cover points of the checkers: {hit} of {len(plan)} hit")
    detail = []
    for name, line, label in plan:
        count = user_hits.get((name, line))
        if count is None:
            verdict = "NOT BUILT"
        else:
            verdict = "hit" if count > 0 else "MISSED"
        detail.append(f"  {verdict:9s} {count or 0:9d}  {name}:{line} {label}")
        if verdict == "MISSED" and label in known_points:
            notes.append(f"cover point {label} at {name}:{line} missed, known issue")
        elif verdict != "hit":
            problems.append(f"cover point {label} at {name}:{line} {verdict.lower()}")

    # UNCOVERED
    detail.append("")
    detail.append("lines and branches never reached")
    missed_lines = collections.defaultdict(set)
    for (name, line), count in line_hits.items():
        if count == 0:
            missed_lines[name].add(line)
    missed_branches = collections.defaultdict(list)
    for (name, line, _, kind), count in sorted(branch_hits.items(), key=lambda item: (item[0][0], item[0][1])):
        if count == 0:
            missed_branches[name].append(f"{line} {kind}")
    for name in sorted(set(missed_lines) | set(missed_branches)):
        detail.append(f"  {name}")
        if missed_lines[name]:
            detail.append(f"    lines {ranges(missed_lines[name])}")
        if missed_branches[name]:
            detail.append(f"    branches {', '.join(missed_branches[name])}")
    return finish(args, report, problems, notes, detail)


def figure_text(hit, total):
    return f"{hit:6d}/{total:<6d}{percent(hit, total):>7s}"


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}%" if total else "n/a"


def finish(args, report, problems, notes, detail):
    """Print the summary and write it to report.txt together with every point listed."""
    closing = [""] + [f"note: {note}" for note in notes]
    closing += [f"FAIL: {problem}" for problem in problems]
    closing.append("coverage FAILED" if problems else "coverage passed")
    (args.dir / "report.txt").write_text("\n".join(report + [""] + detail + closing) + "\n")
    print("\n".join(report + closing))
    print(f"full list in {args.dir / 'report.txt'}, annotated sources in {args.dir / 'annotated'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
