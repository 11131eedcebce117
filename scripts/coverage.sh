#!/usr/bin/env bash
# Merges the coverage data of the last make test and checks it.
# usage: coverage.sh BUILD_DIR
set -euo pipefail

build_dir=$1
cov_dir=$build_dir/coverage
list=$build_dir/tests/selected.list
[ -s "$list" ] || { echo "coverage: FAIL no test list in $list"; exit 1; }

# DATA FILES
# Every run leaves one file. A run that fails and is a known issue may have
# left none, and is named.
known=$(grep -v '^\s*#' dv/known_issues.list 2>/dev/null | awk '{print $1}' || true)
files=()
missing=0
while read -r name build seed; do
  dat=$cov_dir/data/${name}_${build}_${seed}.dat
  if [ -s "$dat" ]; then
    files+=("$dat")
  elif grep -qx -e "$name" -e "$name@$build" <<< "$known"; then
    echo "coverage: no data from $name $build seed $seed (known issue)"
  else
    echo "coverage: FAIL no data from $name $build seed $seed ($dat)"
    missing=$((missing + 1))
  fi
done < "$list"
[ $missing -eq 0 ] || exit 1

# MERGE AND REPORT
verilator_coverage --write "$cov_dir/merged.dat" "${files[@]}" > "$cov_dir/merge.log"
rm -rf "$cov_dir/annotated"
verilator_coverage --annotate "$cov_dir/annotated" --annotate-points "$cov_dir/merged.dat" \
  > "$cov_dir/annotate.log"
python3 scripts/coverage_report.py "$cov_dir/merged.dat" dv/coverage/exclusions.txt "${files[@]}" \
  | tee "$cov_dir/report.txt"
echo "coverage: annotated sources in $cov_dir/annotated"
