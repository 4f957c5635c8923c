#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

# Metric name, least allowed value, stage file
CHECKS = [
    ("detailedroute__route__drc_errors", None, "5_2_route.json"),
    ("finish__timing__setup__ws", 0.0, "6_report.json"),
    ("finish__timing__hold__ws", 0.0, "6_report.json"),
]


def main() -> int:
    parser = argparse.ArgumentParser(
        description="Fail on route DRC errors or negative setup or hold slack of a layout."
    )
    parser.add_argument("log_dir", type=pathlib.Path, help="the flow's log folder of the block")
    args = parser.parse_args()

    failed = False
    for name, least, file_name in CHECKS:
        path = args.log_dir / file_name
        try:
            metrics = json.loads(path.read_text())
            value = float(metrics[name])
        except (OSError, ValueError, KeyError) as error:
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
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
