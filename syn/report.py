#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis summary of one build
# =============================================================================
import re
import sys
from pathlib import Path

# The design is rbl_lcc_<build>, or the name given as a third argument
build, work = sys.argv[1], Path(sys.argv[2])
design = sys.argv[3] if len(sys.argv) > 3 else f"rbl_lcc_{build}"
stat = work / "reports/ihp-sg13g2" / design / "base/synth_stat.txt"
sta = work / "logs/ihp-sg13g2" / design / "base/rbl_sta.log"

fields = {}
try:
    stat_text = stat.read_text()
    sta_text = sta.read_text()
except OSError as error:
    sys.exit(f"synth report missing: {error}")

match = re.search(r"Chip area for (?:top )?module.*?:\s*([0-9.]+)", stat_text)
if match:
    fields["area_um2"] = float(match.group(1))
match = re.search(r"^rbl_cells (\d+)", sta_text, re.M)
if match:
    fields["rbl_cells"] = match.group(1)
match = re.search(r"^rbl_wns_slow\n(?:.*\n){0,4}?core_clock\s+(-?[0-9.]+)", sta_text, re.M)
if match:
    fields["rbl_wns_slow"] = match.group(1)

missing = [key for key in ("area_um2", "rbl_cells", "rbl_wns_slow") if key not in fields]
if missing:
    sys.exit(f"synth report for {design} lacks {', '.join(missing)}")

print(f"{design}: cells {fields['rbl_cells']}, area {fields['area_um2']:.0f} um2, "
      f"worst setup slack (slow corner, data pins) {fields['rbl_wns_slow']} ns")

errors = []
if float(fields["rbl_wns_slow"]) < 0:
    errors.append(f"negative setup slack {fields['rbl_wns_slow']} ns at the slow corner")

# -----------------------------------------------------------------------------
# Stream handshake paths
# -----------------------------------------------------------------------------
# Every check prints exactly one count line, and each path found one more line.
for check in ("in", "out"):
    values = re.findall(rf"^rbl_stream_paths {check} (.*)$", sta_text, re.M)
    if len(values) != 1 or not re.fullmatch(r"\d+", values[0].strip()):
        errors.append(f"stream check {check} unparsed: {values}")
        continue
    paths = re.findall(rf"^rbl_stream_path {check} (\S+ \S+)$", sta_text, re.M)
    if int(values[0]) != len(paths):
        errors.append(f"stream check {check} counts {values[0]} paths but lists {len(paths)}")
    elif paths:
        errors.append(f"stream check {check} finds {len(paths)} paths: {', '.join(paths)}")
    else:
        print(f"{design}: no combinational stream path {check}")

if errors:
    sys.exit(f"{design}: " + "; ".join(errors))
