#!/usr/bin/env bash
# Shows a mutant of dv/mutants.tsv equivalent to the design with eqy.
# usage: mutant_eqy.sh <id>, with dv/eqy/<id>.eqy naming the module and its sizes
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants.tsv)
[ -n "$row" ] || { echo "no mutant $id in dv/mutants.tsv" >&2; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ <<< "$row"
dir=build/eqy/$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
cp rtl/*.sv rtl/*.svh "$dir/gold/"
cp rtl/*.sv rtl/*.svh "$dir/gate/"
OLD=$old NEW=$new awk -v n="$line" '
  NR == n && (i = index($0, ENVIRON["OLD"])) {
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
    hit = 1
  }
  { print }
  END { exit !hit }' "$file" > "$dir/gate/$(basename "$file")"
cp "dv/eqy/$id.eqy" "$dir/"
cd "$dir"
cores=$(nproc)
eqy -j "${EQY_JOBS:-$(( cores > 1 ? 2 : 1 ))}" -f "$id.eqy"
