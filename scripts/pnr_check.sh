#!/usr/bin/env bash
set -euo pipefail
work=$1 design=$2 router=$3
logs=$work/logs/asap7/$design/base
results=$work/results/asap7/$design/base

# ROUTING
ROUTED_DB=$results/6_final.odb "$router" -exit -no_splash syn/unrouted.tcl

# CORNERS
# The flow's metrics give only the worst slack of both corners, so each corner is timed again.
ROUTED_DB=$results/6_final.odb ROUTED_SDC=$results/6_final.sdc ROUTED_SPEF=$results/6_final.spef \
  "$router" -exit -no_splash syn/corners.tcl >"$work/corners.log" 2>&1 || {
  cat "$work/corners.log"
  echo "pnr: the corners were not timed" >&2
  exit 1
}

# METRICS
python3 - "$logs" "$work/corners.log" "$work/summary.txt" <<'PYTHON'
import glob, json, re, sys

metrics = {}
for path in sorted(glob.glob(sys.argv[1] + "/*.json")):
    with open(path) as file:
        metrics.update(json.load(file))
corners = {}
resets = {}
with open(sys.argv[2]) as file:
    for line in file:
        match = re.match(r"corner (\w+) setup (\S+) hold (\S+)$", line.strip())
        if match:
            corners[match[1]] = (float(match[2]), float(match[3]))
        match = re.match(r"corner (\w+) recovery (\S+) removal (\S+)$", line.strip())
        if match:
            resets[match[1]] = (match[2], match[3])

checks = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("detailedroute__antenna__violating__nets", lambda value: value == 0, "antenna violations"),
]
failed = False
lines = []
for key, good, label in checks:
    if key not in metrics:
        lines.append(f"{label}: missing from the flow's metrics FAIL")
        failed = True
        continue
    verdict = "ok" if good(metrics[key]) else "FAIL"
    failed |= verdict != "ok"
    lines.append(f"{label}: {metrics[key]} {verdict}")
for corner in ("WC", "BC"):
    if corner not in corners:
        lines.append(f"corner {corner}: not timed FAIL")
        failed = True
        continue
    for kind, slack in zip(("setup", "hold"), corners[corner]):
        verdict = "ok" if slack >= 0 else "FAIL"
        failed |= verdict != "ok"
        lines.append(f"worst {kind} slack at {corner} (ps): {slack:.1f} {verdict}")
# A unit without a reset port reports none. Any other word means that the release was not timed.
for corner in ("WC", "BC"):
    if corner not in resets:
        lines.append(f"corner {corner}: reset release not timed FAIL")
        failed = True
        continue
    for kind, slack in zip(("recovery", "removal"), resets[corner]):
        if slack == "none":
            lines.append(f"worst {kind} slack at {corner}: no reset")
            continue
        try:
            value = float(slack)
        except ValueError:
            lines.append(f"worst {kind} slack at {corner}: {slack} FAIL")
            failed = True
            continue
        verdict = "ok" if value >= 0 else "FAIL"
        failed |= verdict != "ok"
        lines.append(f"worst {kind} slack at {corner} (ps): {value:.1f} {verdict}")
errors = sum(value for key, value in metrics.items() if key.endswith("flow__errors__count"))
failed |= errors != 0
lines.append(f"flow errors: {errors} {'ok' if errors == 0 else 'FAIL'}")

# Fill and tap cells are left out of the cell count, as in synthesis.
cells = metrics.get("finish__design__instance__count", 0)
for kind in ("fill_cell", "tap_cell"):
    cells -= metrics.get(f"finish__design__instance__count__class:{kind}", 0)
lines.append(f"cells: {cells}")
lines.append(f"cell area (um2): {metrics.get('finish__design__instance__area', 'missing')}")
lines.append(f"die area (um2): {metrics.get('finish__design__die__area', 'missing')}")
with open(sys.argv[3], "w") as file:
    file.write("\n".join(lines) + "\n")
for line in lines:
    print(f"pnr: {line}")
sys.exit(1 if failed else 0)
PYTHON
