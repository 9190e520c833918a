#!/usr/bin/env python3
import json
import pathlib
import sys

FIGURES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "drc_errors"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna_nets"),
    ("6_report.json", "finish__design__instance__area__stdcell", "stdcell_area_um2"),
    ("6_report.json", "finish__design__instance__area__macros", "macro_area_um2"),
    ("6_report.json", "finish__design__die__area", "die_area_um2"),
    ("6_report.json", "finish__design__instance__utilization", "utilization"),
    ("6_report.json", "finish__timing__setup__ws", "setup_worst_slack_ps"),
    ("6_report.json", "finish__timing__setup__tns", "setup_total_neg_ps"),
    ("6_report.json", "finish__timing__hold__ws", "hold_worst_slack_ps"),
    ("6_report.json", "finish__timing__hold__tns", "hold_total_neg_ps"),
]


def main():
    work, design = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    gds = work / "results" / "asap7" / design / "base" / "6_final.gds"
    missing = []
    lines = [f"{'unit':22s} {design}"]

    for name, key, label in FIGURES:
        try:
            value = json.loads((logs / name).read_text())[key]
        except (OSError, ValueError, KeyError) as error:
            missing.append(f"{name}:{key} ({error})")
            continue
        lines.append(f"{label:22s} {value}")
    if not gds.is_file() or gds.stat().st_size == 0:
        missing.append(str(gds))

    print("\n".join(lines))
    for item in missing:
        print(f"missing {item}")
    if missing:
        return 1

    # A layout with rule errors is not finished, whatever its timing.
    if any(line.split()[0] in ("drc_errors", "antenna_nets") and line.split()[1] != "0" for line in lines):
        print("layout has routing rule or antenna errors")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
