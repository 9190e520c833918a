#!/usr/bin/env python3
import re
import sys

UNIT_LINE = re.compile(r"^Unit (\S+) endpoints (\d+) timed (\d+)(?: slack (\S+) pin (\S+))?$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (\S+)$")
STARTPOINT_LINE = re.compile(r"^Startpoint (\S+),")
STAGE_LINE = re.compile(r"^\s*([-0-9.]+)\s+([-0-9.]+)\s+[v^]\s+(\d+)\s+[-0-9.]+\s+[-0-9.]+\s+(\S+) -> (\S+) \((\S+)\)")
SLACK_LINE = re.compile(r"^\s*([-0-9.]+)\s+slack \((met|VIOLATED|violated)\)")
ADDER_CELL = re.compile(r"^(FA|HA|MAJ)")


def parse_units(lines, problems):
    units = []
    current = None
    in_units = False
    for number, line in enumerate(lines, 1):
        if line.startswith("Section "):
            in_units = line == "Section units"
            current = None
            continue
        if not in_units:
            continue
        match = UNIT_LINE.match(line)
        if match:
            name, count, timed, slack, pin = match.groups()
            current = {"unit": name, "endpoints": int(count), "timed": int(timed), "line": number,
                       "pin": pin, "slack": float(slack) if slack else None,
                       "stages": 0, "adders": 0, "fanout": 0, "fanout_cell": "-"}
            units.append(current)
            continue
        if current is None or current["slack"] is None:
            if line.strip():
                problems.append(f"line {number}: text outside a unit: {line}")
            continue
        match = ENDPOINT_LINE.match(line)
        if match:
            current["end"] = match.group(1)
            current["end_slack"] = float(match.group(2))
            continue
        match = STARTPOINT_LINE.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = STAGE_LINE.match(line)
        if match:
            fanout = int(match.group(3))
            cell = match.group(6)
            current["stages"] += 1
            if ADDER_CELL.match(cell):
                current["adders"] += 1
            if fanout > current["fanout"]:
                current["fanout"] = fanout
                current["fanout_cell"] = cell
            continue
        match = SLACK_LINE.match(line)
        if match:
            current["path_slack"] = float(match.group(1))
    return units


def check_unit(unit, problems):
    if unit["slack"] is None:
        return
    for key in ("end", "start", "path_slack"):
        if key not in unit:
            problems.append(f"unit {unit['unit']} (line {unit['line']}): no {key} in its path")
            return
    if unit["end"] != unit["pin"]:
        problems.append(f"unit {unit['unit']}: path ends at {unit['end']}, not at {unit['pin']}")
    for key in ("end_slack", "path_slack"):
        if abs(unit[key] - unit["slack"]) > 0.05:
            problems.append(f"unit {unit['unit']}: path slack {unit[key]} against {unit['slack']}")
    if unit["stages"] == 0:
        problems.append(f"unit {unit['unit']}: no stage of its path was read")


def main():
    if len(sys.argv) < 3:
        print("usage: synth_paths.py PATHS_RPT TABLE [UNIT..]", file=sys.stderr)
        return 2
    report, table = sys.argv[1], sys.argv[2]
    expected = sys.argv[3:]
    try:
        with open(report) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"{report}: {error}")
        return 1

    problems = []
    if "Section end" not in lines:
        problems.append("the report has no end line, so the script stopped early")
    units = parse_units(lines, problems)
    if not units:
        problems.append("no unit in the report")
    for unit in units:
        check_unit(unit, problems)
    names = {unit["unit"] for unit in units}
    for name in expected:
        if name not in names:
            problems.append(f"unit {name} has no endpoint in the report")

    rows = []
    for unit in sorted(units, key=lambda unit: (unit["slack"] is None, unit["slack"] or 0.0)):
        if unit["slack"] is None:
            rows.append(f"{unit['unit']:<24} untimed   endpoints {unit['endpoints']}")
            continue
        rows.append(f"{unit['unit']:<24} {unit['slack']:10.1f} ps  endpoints {unit['endpoints']}  "
                    f"stages {unit['stages']}  adders {unit['adders']}  "
                    f"fanout {unit['fanout']} ({unit['fanout_cell']})\n"
                    f"{'':<24} from {unit['start']}\n"
                    f"{'':<24} to   {unit['end']}")
    with open(table, "w") as handle:
        handle.write("\n".join(rows) + "\n")
    print("\n".join(rows))

    for problem in problems:
        print(f"{report}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
