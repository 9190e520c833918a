#!/usr/bin/env python3
import json
import pathlib
import sys

FIGURES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "drc_errors"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna_nets"),
    ("6_report.json", "finish__design__instance__count__stdcell", "stdcells"),
    ("6_report.json", "finish__design__instance__count__class:tap_cell", "tap_cells"),
    ("6_report.json", "finish__design__instance__count__macros", "macros"),
    ("6_report.json", "finish__design__instance__area__stdcell", "stdcell_area_um2"),
    ("6_report.json", "finish__design__instance__area__macros", "macro_area_um2"),
    ("6_report.json", "finish__design__die__area", "die_area_um2"),
    ("6_report.json", "finish__design__instance__utilization", "utilization"),
]

CORNERS = ("WC", "BC")
CORNER_KEYS = [f"{check}_{kind}_{corner}" for corner in CORNERS
               for check in ("setup", "hold") for kind in ("ws", "tns")]
NET_KEYS = ["signal_nets", "open_nets"]


def read_corner_file(path, missing):
    values = {}
    try:
        text = path.read_text()
    except OSError as error:
        missing.append(f"{path} ({error})")
        return values
    for line in text.splitlines():
        words = line.split()
        if len(words) != 2:
            missing.append(f"{path}: unparsed line '{line}'")
            continue
        try:
            values[words[0]] = float(words[1])
        except ValueError:
            missing.append(f"{path}: unparsed value '{line}'")
    for key in CORNER_KEYS + NET_KEYS:
        if key not in values:
            missing.append(f"{path}:{key}")
    return values


def main():
    work, design = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    gds = work / "results" / "asap7" / design / "base" / "6_final.gds"
    missing = []
    figures = {}

    for name, key, label in FIGURES:
        try:
            figures[label] = json.loads((logs / name).read_text())[key]
        except (OSError, ValueError, KeyError) as error:
            missing.append(f"{name}:{key} ({error})")
    if "stdcells" in figures and "tap_cells" in figures:
        figures["cells"] = figures["stdcells"] - figures["tap_cells"]

    corner_values = read_corner_file(reports / "6_corners.txt", missing)
    for key in NET_KEYS + CORNER_KEYS:
        if key in corner_values:
            value = corner_values[key]
            figures[key] = int(value) if key in NET_KEYS else round(value, 1)
    if not gds.is_file() or gds.stat().st_size == 0:
        missing.append(str(gds))

    print(f"{'unit':22s} {design}")
    for label, value in figures.items():
        print(f"{label:22s} {value}")
    for item in missing:
        print(f"missing {item}")
    if missing:
        return 1

    # A layout with rule errors or open nets is not finished, whatever its timing.
    status = 0
    if figures["drc_errors"] != 0 or figures["antenna_nets"] != 0 or figures["open_nets"] != 0:
        print("layout has routing rule or antenna errors or open nets")
        status = 1

    # signoff timing at both corners
    for key in CORNER_KEYS:
        value = corner_values[key]
        if (key.split("_")[1] == "ws" and value < 0) or (key.split("_")[1] == "tns" and value != 0):
            print(f"timing not met: {key} {value}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
