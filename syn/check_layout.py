#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

# Metric name, least allowed value (None: must be 0), stage file
METRICS = [
    ("detailedroute__route__drc_errors", None, "5_2_route.json"),
    ("detailedroute__route__drc_errors_not_counted", None, "5_2_route.json"),
    ("finish__timing__setup__ws", 0.0, "6_report.json"),
    ("finish__timing__hold__ws", 0.0, "6_report.json"),
]
# Slack reports of layout_reports.tcl, one for each corner and delay
CORNERS = ("WC", "BC")
DELAYS = {"max": "setup", "min": "hold"}
SLACK_ROW = re.compile(r"^(\S+)\s+(-?[0-9]+(?:\.[0-9]+)?)$")
ROUTED_REPORT = "6_routed.rpt"


def check_metrics(log_dir):
    failed = False
    for name, least, file_name in METRICS:
        path = log_dir / file_name
        try:
            metrics = json.loads(path.read_text())
            value = float(metrics[name])
        except (OSError, ValueError, KeyError, TypeError) as error:
            print(f"error: {name} not read from {path}: {error}")
            failed = True
            continue
        if least is None:
            passed = value == 0
            rule = "must be 0"
        else:
            passed = value >= least
            rule = f"must be at least {least:g}"
        print(f"{name} = {value:g} ({'ok' if passed else 'fails, ' + rule})")
        failed |= not passed
    return failed


def check_corners(report_dir):
    failed = False
    for corner in CORNERS:
        for delay, check in DELAYS.items():
            path = report_dir / f"6_slack_{corner}_{delay}.rpt"
            try:
                lines = path.read_text().splitlines()
            except OSError as error:
                print(f"error: {check} slack at {corner} not read: {error}")
                failed = True
                continue
            rows = []
            for number, line in enumerate(lines, 1):
                line = line.strip()
                if not line or line.startswith("-") or line.split() == ["Group", "Slack"]:
                    continue
                match = SLACK_ROW.match(line)
                if not match:
                    print(f"error: {path.name}:{number}: line not understood: {line}")
                    failed = True
                    continue
                rows.append((match.group(1), float(match.group(2))))
            if not rows:
                print(f"error: no path group in {path.name}")
                failed = True
            for group, value in rows:
                passed = value >= 0
                print(f"{check} slack at {corner}, {group} = {value:g} "
                      f"({'ok' if passed else 'fails, must be at least 0'})")
                failed |= not passed
    return failed


def check_routed(report_dir):
    path = report_dir / ROUTED_REPORT
    try:
        text = path.read_text().strip()
    except OSError as error:
        print(f"error: routing state not read: {error}")
        return True
    if text == "routed 1":
        print("every net routed (ok)")
        return False
    print(f"error: {path.name} says '{text}', every net must be routed")
    return True


def main() -> int:
    parser = argparse.ArgumentParser(
        description="Fail on unrouted nets, route DRC errors or negative setup or hold "
        "slack at any corner of a layout."
    )
    parser.add_argument("log_dir", type=pathlib.Path, help="the flow's log folder of the block")
    parser.add_argument("report_dir", type=pathlib.Path, help="the flow's report folder of the block")
    args = parser.parse_args()

    failed = check_metrics(args.log_dir)
    failed |= check_routed(args.report_dir)
    failed |= check_corners(args.report_dir)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
