#!/usr/bin/env bash
# Line, branch and cover-point coverage from the merged Verilator runs
# Usage: report.sh DIR TARGET_PERCENT RTL_LIST EXCLUSIONS RUN.result...
set -euo pipefail
dir=$1
target=$2
rtl_list=$3
exclusions=$4
shift 4
report=$dir/report
status=0
fail() {
  echo "coverage: $*"
  status=1
}

rm -rf "$report"
mkdir -p "$report"
mapfile -t shipped < <(grep -E '^rtl/[^ ]+\.sv$' "$rtl_list")
test ${#shipped[@]} -gt 0 || fail "no RTL files in $rtl_list"

# Runs. A failing run of a test listed in dv/known_failures.txt is left out and named.
known=$(awk '!/^#/ && NF { print $1 }' "$(dirname "$0")/../known_failures.txt")
runs=()
for result in "$@"; do
  run=${result%.result}
  name=$(basename "$run")
  if ! grep -qx pass "$result" 2> /dev/null && grep -qx "${name%.s*}" <<< "$known"; then
    echo "coverage: known failure $name left out"
  elif ! grep -qx pass "$result" 2> /dev/null; then
    fail "run $(basename "$run") did not pass, see $run.log"
  elif [ ! -s "$run.dat" ]; then
    fail "run $(basename "$run") wrote no coverage data"
  else
    runs+=("$run.dat")
  fi
done
if [ ${#runs[@]} -eq 0 ]; then
  fail "no coverage data"
  exit 1
fi

# Every exclusion, in the exclusion file or as a pragma in the RTL, follows a comment with its reason
unexplained=$(awk 'FNR == 1 { prev = "" }
  (FILENAME ~ /\.vlt$/ && /^[[:space:]]*coverage_off/) || (FILENAME !~ /\.vlt$/ && /verilator coverage_off/) {
    if (prev !~ /^[[:space:]]*\/\//) print FILENAME ":" FNR
  }
  NF { prev = $0 }' "$exclusions" "${shipped[@]}")
for place in $unexplained; do
  fail "$place: coverage exclusion without a reason"
done

verilator_coverage --write "$report/merged.dat" "${runs[@]}" > /dev/null

# Shipped RTL points, line and branch, with instances and parameter sets folded into one count
# per source point. Checking code between `ifndef SYNTHESIS and its `endif never reaches the
# chip, so its points are left out.
awk '/^[[:space:]]*`ifn?def/ && (depth || /`ifndef SYNTHESIS/) { if (!depth) start = FNR; depth++ }
  /^[[:space:]]*`endif/ && depth { if (!--depth) print FILENAME, start, FNR }' "${shipped[@]}" \
  > "$report/simulation_only.txt"
printf '\001f\002%s\001\n' "${shipped[@]}" > "$report/files.pattern"
{
  echo "# SystemC::Coverage-3"
  { grep -aF -f "$report/files.pattern" "$report/merged.dat" || true; } |
    { grep -aE $'\001t\002(line|branch)\001' || true; } |
    awk -v ranges="$report/simulation_only.txt" '
      BEGIN {
        while ((getline range < ranges) > 0) {
          split(range, part, " ")
          n++
          file[n] = part[1]
          low[n] = part[2]
          high[n] = part[3]
        }
      }
      {
        match($0, /\001f\002[^\001]*/)
        f = substr($0, RSTART + 3, RLENGTH - 3)
        match($0, /\001l\002[0-9]+/)
        l = substr($0, RSTART + 3, RLENGTH - 3) + 0
        for (i = 1; i <= n; i++) if (f == file[i] && l >= low[i] && l <= high[i]) next
        print
      }' |
    sed -E 's/\x01(h|page)\x02[^\x01'"'"']*//g'
} > "$report/rtl_instances.dat"
verilator_coverage --write "$report/rtl.dat" "$report/rtl_instances.dat" > /dev/null
verilator_coverage --annotate "$report/annotated" --annotate-min 1 --annotate-all "$report/rtl.dat" \
  > "$report/annotate.log"

# Per file: lines executed (not marked % by the annotation) and branch arms taken. An arm is
# every point other than a plain block: if, else, elsif, case item, and either side of ?:.
printf '%-34s %17s %17s\n' file lines branches > "$report/summary.txt"
line_hit=0
line_all=0
arm_hit=0
arm_all=0
for file in "${shipped[@]}"; do
  annotated=$report/annotated/$(basename "$file")
  if [ ! -f "$annotated" ]; then
    # A file of wiring alone (instances, no assign or always) gives no coverage points
    if grep -qE '^[[:space:]]*(always|assign)' "$file"; then
      fail "$file: no test reaches it"
    fi
    continue
  fi
  lines=$(grep -cE '^[ %~][0-9]{6}' "$annotated" || true)
  missed=$(grep -cE '^%[0-9]{6}' "$annotated" || true)
  read -r arms taken < <(grep -aF $'\001f\002'"$file"$'\001' "$report/rtl.dat" |
    awk '!/\001o\002block\001/ { arms++; if ($NF > 0) taken++ } END { print arms + 0, taken + 0 }')
  printf '%-34s %8d / %-6d %8d / %-6d\n' "$file" $((lines - missed)) "$lines" "$taken" "$arms" \
    >> "$report/summary.txt"
  line_hit=$((line_hit + lines - missed))
  line_all=$((line_all + lines))
  arm_hit=$((arm_hit + taken))
  arm_all=$((arm_all + arms))
done
cat "$report/summary.txt"
percent() { awk -v hit="$1" -v all="$2" 'BEGIN { printf "%.1f", all ? 100 * hit / all : 0 }'; }
line_percent=$(percent $line_hit $line_all)
branch_percent=$(percent $arm_hit $arm_all)
echo "MEASURE coverage_line=$line_percent"
echo "MEASURE coverage_branch=$branch_percent"
echo "lines $line_hit of $line_all, branches $arm_hit of $arm_all, target $target%," \
  "lines never run are marked % in $report/annotated"
awk -v value="$line_percent" -v target="$target" 'BEGIN { exit !(value >= target) }' ||
  fail "line coverage $line_percent% is below $target%"
awk -v value="$branch_percent" -v target="$target" 'BEGIN { exit !(value >= target) }' ||
  fail "branch coverage $branch_percent% is below $target%"

# Cover points of the test plan: cover properties, counted once over all their instances, and
# covergroup bins other than ignore and illegal bins
{ grep -aE $'\001t\002(user|covergroup)\001' "$report/merged.dat" || true; } |
  { grep -avE $'\001bin_type\002(ignore|illegal)\001' || true; } |
  awk '
    function field(name) {
      if (!match($0, "\001" name "\002[^\001\047]*")) return ""
      return substr($0, RSTART + length(name) + 2, RLENGTH - length(name) - 2)
    }
    {
      key = field("f") ":" field("l") " " (field("t") == "user" ? field("o") : field("h"))
      total[key] += $NF
    }
    END { for (key in total) print (total[key] > 0 ? "hit" : "missed"), key }' |
  sort -k2 > "$report/cover_points.txt"
points=$(wc -l < "$report/cover_points.txt")
missed=$(grep -c '^missed' "$report/cover_points.txt" || true)
echo "cover points: $((points - missed)) of $points hit"
grep '^missed' "$report/cover_points.txt" | sed 's/^missed/  never hit:/' || true
test "$points" -gt 0 || fail "the testbenches hold no cover property or covergroup"
test "$missed" -eq 0 || fail "$missed cover points never hit"

exit $status
