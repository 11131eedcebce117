#!/usr/bin/env bash
# usage: mutants.sh [id ...]
#        mutants.sh draw <unit-file> <count> <seed>
set -uo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)
table=dv/mutants.tsv

# CANDIDATE LINES AND OPERATORS
# Every operator changes the first occurrence of its old text on the line, as the run does.
read -r -d '' pick_awk <<'EOF'
function close_of(c, p, open, shut,   d, k, ch) {
  d = 0
  for (k = p; k <= length(c); k++) {
    ch = substr(c, k, 1)
    if (ch == open) d++
    else if (ch == shut && --d == 0) return k
  }
  return 0
}
function logic_line(c,   t, w) {
  t = c
  sub(/^[ \t]+/, "", t)
  sub(/^end[ \t]+else[ \t]+/, "", t)
  if (t == "" || t ~ /^[^A-Za-z_]/) return 0
  w = t
  sub(/[^A-Za-z0-9_].*/, "", w)
  if (w ~ /_[te]$/) return 0
  return w !~ /^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|genvar|module|endmodule|import|package|endpackage|function|endfunction|task|endtask|automatic|always|always_ff|always_comb|initial|generate|endgenerate|case|unique|priority|endcase|begin|end|else|struct|enum)$/
}
function op_invert(c,   i, j) {
  if ((i = index(c, "if (")) && (j = close_of(c, i + 3, "(", ")"))) {
    OLD = substr(c, i, j - i + 1)
    NEW = "if (!(" substr(c, i + 4, j - i - 4) "))"
    return 1
  }
  if (match(c, /![A-Za-z_][A-Za-z0-9_.]*/)) {
    OLD = substr(c, RSTART, RLENGTH)
    NEW = substr(OLD, 2)
    return 1
  }
  return 0
}
function swap(c, a, b) {
  if (index(c, a)) { OLD = a; NEW = b; return 1 }
  if (index(c, b)) { OLD = b; NEW = a; return 1 }
  return 0
}
function op_andor(c) { return swap(c, "&&", "||") }
function op_eqne(c) { return swap(c, " == ", " != ") }
function op_ltle(c) {
  if (swap(c, " < ", " <= ") && !(OLD == " <= " && c ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_.:\[\]]*[ \t]*<=/)) return 1
  return swap(c, " > ", " >= ")
}
function value(d, base,   k, v, ch) {
  v = 0
  for (k = 1; k <= length(d); k++) {
    ch = tolower(substr(d, k, 1))
    if (ch != "_") v = v * base + index("0123456789abcdef", ch) - 1
  }
  return v
}
function literal(w, b, v,   s, n) {
  if (b == "d") return w "'d" v
  if (b == "h") return w "'h" sprintf("%x", v)
  for (n = 0; n < w; n++) { s = (v % 2) s; v = int(v / 2) }
  return w "'b" s
}
function op_const(c,   s, off, pre, lit, post, w, b, v) {
  s = c
  off = 0
  while (match(s, /[0-9]+('[bdhBDH][0-9a-fA-F_]+)?/)) {
    pre = substr(c, off + RSTART - 1, 1)
    lit = substr(s, RSTART, RLENGTH)
    post = substr(c, off + RSTART + RLENGTH, 1)
    if (pre !~ /[A-Za-z0-9_$']/ && post !~ /[A-Za-z0-9_']/) {
      if (index(lit, "'")) {
        w = substr(lit, 1, index(lit, "'") - 1)
        b = tolower(substr(lit, index(lit, "'") + 1, 1))
        v = value(substr(lit, index(lit, "'") + 2), b == "h" ? 16 : b == "d" ? 10 : 2)
        lit = literal(w, b, v + 1 < 2 ^ w ? v + 1 : v - 1)
      } else {
        lit = lit + 1
      }
      OLD = pre substr(s, RSTART, RLENGTH) post
      NEW = pre lit post
      return 1
    }
    off += RSTART + RLENGTH - 1
    s = substr(s, RSTART + RLENGTH)
  }
  return 0
}
function op_ternary(c,   q, k, d, ch, colon, a, b) {
  if (!(q = index(c, " ? "))) return 0
  d = 0
  colon = 0
  for (k = q + 3; k <= length(c); k++) {
    ch = substr(c, k, 1)
    if (ch ~ /[([{]/) d++
    else if (ch ~ /[])}]/ && d-- == 0) break
    else if (d == 0 && ch == "?" && !colon) return 0
    else if (d == 0 && ch == ":" && !colon) colon = k
    else if (d == 0 && (ch == ";" || ch == ",")) break
  }
  if (!colon) return 0
  a = substr(c, q + 3, colon - q - 3)
  b = substr(c, colon + 1, k - colon - 1)
  gsub(/^ +| +$/, "", a)
  gsub(/^ +| +$/, "", b)
  OLD = "? " a " : " b
  NEW = "? " b " : " a
  return a != "" && b != "" && index(c, OLD) > 0
}
function op_drop(c,   p, k) {
  if (!match(c, / [&|] /)) return 0
  p = RSTART
  k = p + 3
  if (substr(c, k, 1) ~ /[~!]/) k++
  if (substr(c, k, 1) == "(") {
    if (!(k = close_of(c, k, "(", ")"))) return 0
    k++
  } else {
    while (substr(c, k, 1) ~ /[A-Za-z0-9_.'$]/) k++
    while (substr(c, k, 1) == "[" && (k = close_of(c, k, "[", "]"))) k++
  }
  if (k <= p + 3) return 0
  OLD = substr(c, p, k - p + 1)
  NEW = substr(c, k, 1)
  return 1
}
function apply(n, c) {
  if (n == 0) return op_invert(c)
  if (n == 1) return op_andor(c)
  if (n == 2) return op_eqne(c)
  if (n == 3) return op_ltle(c)
  if (n == 4) return op_const(c)
  if (n == 5) return op_ternary(c)
  return op_drop(c)
}
BEGIN {
  split("invert-condition swap-and-or swap-eq-ne swap-lt-le constant-off-by-one swap-ternary drop-term", names, " ")
  split(picks, order, ",")
}
# Assertions close a module, so nothing after their label is drawn.
/\/\/ ASSERTIONS/ { checks = 1 }
{
  code[NR] = $0
  sub(/\/\/.*/, "", code[NR])
  if (mode == "list" && !checks && logic_line(code[NR]))
    for (n = 0; n < 7; n++) if (apply(n, code[NR])) { print NR; break }
}
END {
  if (mode != "emit") exit
  for (i = 1; i in order; i++)
    for (t = 0; t < 7; t++) {
      n = (i - 1 + t) % 7
      if (apply(n, code[order[i]])) {
        printf "\t%s\t%d\t%s\t%s\t%s\t\n", file, order[i], names[n + 1], OLD, NEW
        break
      }
    }
}
EOF

if [ "${1:-}" = draw ]; then
  [ $# -eq 4 ] || { echo "usage: $0 draw <unit-file> <count> <seed>" >&2; exit 2; }
  lines=$(awk -v mode=list "$pick_awk" "$2" | shuf -n "$3" --random-source=<(yes "$4") | paste -sd,)
  awk -v mode=emit -v picks="$lines" -v file="$2" "$pick_awk" "$2"
  exit
fi

# RUN
# Each mutant is applied to its own copy of rtl/ and run against its test.
# Only the test's own failure is a kill: a build error or a wall-clock time-out
# is an error.
run_row() {
  local row=$1
  local field id file line old new test dir result=error
  mapfile -t field < <(tr '\t' '\n' <<< "$row")
  id=${field[0]} file=${field[1]} line=${field[2]} old=${field[4]} new=${field[5]:-} test=${field[6]:-}
  dir=build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  # A row claimed equivalent is proved again with eqy instead of simulated.
  if [[ ${field[7]:-} == equivalent:* ]]; then
    if EQY_JOBS=1 "$repo/scripts/mutant_eqy.sh" "$id" < /dev/null > "$dir/log" 2>&1 \
        && grep -q "DONE (PASS" "$dir/log"; then
      result=equivalent
    fi
    printf '%s\t%s\t%s\n' "$id" "$result" "eqy" > "$dir/result"
    return
  fi
  cp -r rtl "$dir/rtl"
  if [[ $file != rtl/* ]] || ! OLD=$old NEW=$new awk -v n="$line" '
      NR == n && (i = index($0, ENVIRON["OLD"])) {
        $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
        hit = 1
      }
      { print }
      END { exit !hit }' "$file" > "$dir/$file"; then
    echo "old text not found on line $line of $file" > "$dir/log"
  else
    make -C "$repo" -j 1 RTL_DIR="$dir/rtl" BUILD_DIR="$dir" COVERAGE=0 test-one TEST="$test" < /dev/null > "$dir/log" 2>&1
    summary=$(grep -E '^tests: [0-9]+ passed, [0-9]+ failed' "$dir/log" | tail -1)
    if [[ $summary =~ ([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then
      if [ "${BASH_REMATCH[1]}" -gt 0 ]; then
        result=survived
      elif grep -qsE 'TEST FAILED|[Aa]ssertion .*failed' "$dir"/tests/*.log "$dir"/hn_tests/*.log; then
        result=killed
      fi
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$test" > "$dir/result"
}
export -f run_row
export repo

mkdir -p build/mutants
rows=()
while IFS= read -r row; do
  [[ -z $row || $row == '#'* || $row == id$'\t'* ]] && continue
  id=${row%%$'\t'*}
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qxF "$id"; then
    continue
  fi
  rows+=("$row")
done < "$table"

# Every row runs one process at a time, so one row per core.
jobs=${MUTANT_JOBS:-$(nproc)}
printf '%s\0' "${rows[@]}" | xargs -0 -P "$jobs" -I{} bash -c 'run_row "$1"' _ {}

# A survivor with a reason in the waiver column is waived, two at most. A
# row whose reason starts with "equivalent:" passes only if eqy proves it. A
# mutant named in dv/known_issues.list is reported but does not fail the run.
known=$(grep -v '^\s*#' dv/known_issues.list 2>/dev/null | awk '{print $1}')
passed=0
failed=0
waived=0
unexpected=0
for row in "${rows[@]}"; do
  mapfile -t field < <(tr '\t' '\n' <<< "$row")
  id=${field[0]}
  waiver=${field[7]:-}
  line=$(cat "build/mutants/$id/result" 2>/dev/null || printf '%s\terror\t-\n' "$id")
  if [[ $line == *$'\t'killed$'\t'* || $line == *$'\t'equivalent$'\t'* ]]; then
    passed=$((passed + 1))
    echo "$line"
  elif [[ $line == *$'\t'survived$'\t'* && -n $waiver ]]; then
    waived=$((waived + 1))
    echo "$line (waived: $waiver)"
  else
    failed=$((failed + 1))
    if grep -qx "$id" <<< "$known"; then
      echo "$line (known issue)"
    else
      unexpected=$((unexpected + 1))
      echo "$line"
    fi
  fi
done

echo "mutants waived: $waived"
echo "mutants: $passed passed, $failed failed"
[ $unexpected -eq 0 ] && [ $waived -le 2 ]
