#!/usr/bin/env bash
set -euo pipefail
work=$1 design=$2 router=$3
logs=$work/logs/asap7/$design/base
results=$work/results/asap7/$design/base

# ROUTING
ROUTED_DB=$results/6_final.odb "$router" -exit -no_splash syn/unrouted.tcl

# METRICS
# The flow's worst slacks cover both corners.
python3 - "$logs" <<'PYTHON'
import glob, json, sys

metrics = {}
for path in sorted(glob.glob(sys.argv[1] + "/*.json")):
    with open(path) as file:
        metrics.update(json.load(file))

checks = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("detailedroute__antenna__violating__nets", lambda value: value == 0, "antenna violations"),
    ("finish__timing__setup__ws", lambda value: value >= 0, "worst setup slack (ps)"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "worst hold slack (ps)"),
]
failed = False
for key, good, label in checks:
    if key not in metrics:
        print(f"pnr: {label}: missing from the flow's metrics")
        failed = True
        continue
    verdict = "ok" if good(metrics[key]) else "FAIL"
    failed |= verdict != "ok"
    print(f"pnr: {label}: {metrics[key]} {verdict}")
errors = sum(value for key, value in metrics.items() if key.endswith("flow__errors__count"))
print(f"pnr: flow errors: {errors} {'ok' if errors == 0 else 'FAIL'}")
sys.exit(1 if failed or errors else 0)
PYTHON
