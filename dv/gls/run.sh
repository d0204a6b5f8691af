#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level simulation of the RS(255,239) netlist
# =============================================================================

set -uo pipefail

fail() {
  echo "gls: $*" >&2
  echo "gls: FAILED" >&2
  exit 1
}

[ $# -eq 2 ] || fail "usage: run.sh <netlist> <output folder>"
netlist=$(realpath -m "$1")
out=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/../.." && pwd)
case_name=lcc_255_239_gls
case_file=$root/dv/tests/cases/$case_name.json
python=${PYTHON:-python3}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT is not set"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
models=("$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"
        "$sram/RM_IHPSG13_1P_256x16_c2_bm_bist.v" "$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v")
for model in "${models[@]}"; do
  [ -f "$model" ] || fail "PDK model $model not found"
done
for tool in iverilog vvp slang "$python"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

[ -f "$netlist" ] || fail "no netlist at $netlist, run make synth BUILDS=255_239 first"
rtl=("$root/rtl/rbl_lcc_255_239.sv" "$root/rtl/rbl_lcc_255_239.f" "$root/rtl/rbl_core.f")
for source in $(sed -e 's|//.*||' -e '/^[-+]/d' "$root/rtl/rbl_core.f"); do
  rtl+=("$root/rtl/$source")
done
for source in "${rtl[@]}"; do
  [ -f "$source" ] || fail "RTL file $source not found"
  [ "$source" -nt "$netlist" ] \
    && fail "netlist $netlist is older than $source, run make synth BUILDS=255_239 again"
done

# -----------------------------------------------------------------------------
# Stimulus and expected beats from the model
# -----------------------------------------------------------------------------
mkdir -p "$out" || fail "cannot create $out"
"$python" "$root/dv/model/gen.py" --case "$case_file" --out "$out/$case_name" \
  || fail "the model did not write the files of $case_name"

# -----------------------------------------------------------------------------
# Constants of the RTL and testbench packages
# -----------------------------------------------------------------------------
"$python" "$root/dv/gls/gls_constants.py" --out "$out/rbl_gls_const_pkg.sv" \
  --name rbl_gls_const_pkg --package rbl_types_pkg --package rbl_tb_pkg \
  "$root/rtl/rbl_gf_pkg.sv" "$root/rtl/rbl_types_pkg.sv" "$root/dv/tb/rbl_tb_pkg.sv" \
  || fail "the package constants could not be read"

# Icarus reads command files ahead of the other sources, so the package that
# the testbench imports is given in a command file of its own.
echo "$out/rbl_gls_const_pkg.sv" > "$out/rbl_gls_const.f"

# -----------------------------------------------------------------------------
# Compile
# -----------------------------------------------------------------------------
# FUNCTIONAL selects the macro model without timing checks. The cell models
# print one warning per edge-sensitive ifnone path, which -gno-specify drops,
# so those lines are kept out of the console.
cd "$root/dv/gls" || fail "dv/gls not found"
iverilog -g2012 -gno-specify -DFUNCTIONAL -s rbl_gls_tb -o "$out/rbl_gls.vvp" \
  -f "$out/rbl_gls_const.f" -f rbl_gls.f "$netlist" "${models[@]}" > "$out/compile.log" 2>&1
status=$?
grep -v "sorry: ifnone with an edge-sensitive path" "$out/compile.log"
[ $status -eq 0 ] || fail "iverilog failed, see $out/compile.log"

# -----------------------------------------------------------------------------
# Simulate
# -----------------------------------------------------------------------------
start=$(date +%s.%N)
vvp -n "$out/rbl_gls.vvp" +stim="$out/$case_name.stim" +exp="$out/$case_name.exp" +seed=1 \
  ${GLS_ARGS:-} 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
awk -v start="$start" -v stop="$(date +%s.%N)" \
  'BEGIN { printf "gls: simulation wall time %.0f s\n", stop - start }'

[ $status -eq 0 ] || fail "vvp exit code $status"
grep -q "^TEST PASSED" "$out/sim.log" || fail "no TEST PASSED line in $out/sim.log"
echo "gls: PASSED"
