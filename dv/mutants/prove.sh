#!/usr/bin/env bash
# =============================================================================
# prove.sh : eqy equivalence check of one mutant row
# =============================================================================
# usage: prove.sh ID [slang parameter overrides such as -G NSYM=16]
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
shift

IFS=$'\t' read -r _ file _ _ _ _ _ _ old new < <(awk -F'\t' -v id="$id" '$1 == id' "$ROOT/dv/mutants/mutants.tsv")
[[ -n ${file:-} ]] || { echo "no row $id"; exit 2; }

dir=$ROOT/build/mutants/eqy/$id
module=$(basename "$file" .sv)
rm -rf "$dir"
mkdir -p "$dir"
cp "$ROOT/$file" "$dir/gold.sv"
cp "$ROOT/$file" "$dir/gate.sv"
OLD=$old NEW=$new python3 - "$dir/gate.sv" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [index for index, line in enumerate(lines) if line.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("old text not found exactly once")
line = lines[hits[0]]
lines[hits[0]] = line[:len(line) - len(line.lstrip())] + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

packages="$ROOT/rtl/rbl_gf_pkg.sv $ROOT/rtl/rbl_types_pkg.sv"
for side in gold gate; do
  printf '[%s]\nread_slang -D SYNTHESIS %s %s.sv --top %s %s\nprep -top %s\n\n' \
    "$side" "$packages" "$side" "$module" "$*" "$module"
done > "$dir/$id.eqy"
printf '[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' >> "$dir/$id.eqy"

cd "$dir"
eqy -f "$id.eqy"
