#!/usr/bin/env bash
# Mutant runs: each row of the table on its own copy of rtl/, against the row's test
# Usage: run.sh [UNIT...]   with TABLE, MUTANT_DIR, TEST_TIMEOUT and JOBS taken from the environment
set -uo pipefail
table=${TABLE:-dv/mutants/table.tsv}
work=${MUTANT_DIR:-build/mutants}
limit=${TEST_TIMEOUT:-600}
export TABLE=$table MUTANT_DIR=$work TEST_TIMEOUT=$limit

rows() {
  grep -v -e '^#' -e '^id'$'\t' -e '^$' "$table"
}

# The test's file list, copied with every rtl/ path moved into the mutant's folder
rewrite() {
  local list=$1 dir=$2 entry
  local copy=$dir/lists/${list//\//_}
  mkdir -p "$dir/lists"
  while read -r entry || [ -n "$entry" ]; do
    case $entry in
      -f\ *) echo "-f $(rewrite "${entry#-f }" "$dir")" ;;
      *) sed -E "s#(^|[[:space:]+])rtl/#\\1$dir/rtl/#g" <<< "$entry" ;;
    esac
  done < "$list" > "$copy"
  echo "$copy"
}

test_info() {
  make -s --no-print-directory test-info TEST="$1" FILES="$2" SEED="${3:-1}" 2> /dev/null |
    sed -n "s/^$4 //p"
}

# One mutant: its result goes to DIR/result as status, tab, note, and to the output
run_one() {
  local id file line unit pool operator old new test waiver
  IFS=$'\t' read -r id file line unit pool operator old new test waiver \
    < <(rows | awk -F'\t' -v id="$1" '$1 == id')
  local dir=$work/$id
  finish() {
    printf '%s\t%s\n' "$1" "$2" > "$dir/result"
    printf '%-4s %-9s %-6s %s:%s  %s\n' "$id" "$1" "$test" "$file" "$line" "$2"
  }
  rm -rf "$dir"
  mkdir -p "$dir"

  # An equivalent row passes only when its proof runs again and closes
  if [[ $waiver == equivalent:* ]]; then
    if PROOF_DIR=$work/proofs dv/mutants/equiv.sh "$id" > "$dir/proof.log" 2>&1; then
      finish equivalent "proved, see $dir/proof.log"
    else
      finish error "proof did not close, see $dir/proof.log"
    fi
    return
  fi
  cp -r rtl "$dir/rtl"

  # Apply the row. Spacing is compared loosely, since formatting may realign a line.
  local current indent
  current=$(sed -n "${line}p" "$file")
  indent=${current%%[![:space:]]*}
  if [ "$(tr -s ' ' <<< "${current#"$indent"}")" != "$(tr -s ' ' <<< "$old")" ]; then
    finish error "line $line of $file does not read as the table's old text"
    return
  fi
  NEW_LINE=$indent$new awk -v number="$line" 'FNR == number { print ENVIRON["NEW_LINE"]; next } 1' \
    "$file" > "$dir/$file"

  # Build, then every seed until one fails
  local list copy seed status
  list=$(test_info "$test" none 1 list)
  if [ -z "$list" ]; then
    finish error "no registered test '$test'"
    return
  fi
  copy=$(rewrite "$list" "$dir")
  if ! grep -rqx -e "$dir/$file" "$dir/lists"; then
    finish error "test '$test' does not compile $file"
    return
  fi
  if ! $(test_info "$test" "$copy" 1 check) > "$dir/build.log" 2>&1; then
    finish error "build error, see $dir/build.log"
    return
  fi
  for seed in $(test_info "$test" "$copy" 1 seeds); do
    timeout "$limit" $(test_info "$test" "$copy" "$seed" run) > "$dir/s$seed.log" 2>&1
    status=$?
    if [ $status -eq 124 ]; then
      finish timeout "seed $seed ran past ${limit}s, see $dir/s$seed.log"
      return
    elif [ $status -gt 124 ]; then
      finish error "seed $seed ended with status $status, see $dir/s$seed.log"
      return
    elif [ $status -ne 0 ] || ! grep -q '^TEST PASSED' "$dir/s$seed.log" || grep -q 'TEST FAILED' "$dir/s$seed.log"; then
      finish killed "seed $seed"
      return
    fi
  done
  if [[ $waiver == open:* ]]; then
    finish survived "known issue: ${waiver#open: }"
  elif [ "$waiver" != "-" ]; then
    finish survived "waived: $waiver"
  else
    finish survived "every seed passed"
  fi
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

test -f "$table" || {
  echo "mutants: no table $table"
  exit 1
}
waived=$(rows | awk -F'\t' '$10 != "-" && $10 !~ /^(equivalent|open): /' | wc -l)
units=" $* "
ids=$(rows | awk -F'\t' -v units="$units" 'units == "  " || index(units, " " $4 " ") { print $1 }')
for unit in "$@"; do
  rows | awk -F'\t' -v unit="$unit" '$4 == unit { found = 1 } END { exit !found }' ||
    echo "mutants: the table has no rows for unit $unit"
done
if [ -z "$ids" ]; then
  echo "mutants: no rows selected"
  exit 1
fi

mkdir -p "$work"
printf '%s\n' $ids | xargs -P "${JOBS:-$(nproc)}" -I{} "$0" --one {}

# Summary
killed=0
survived=0
equivalent=0
errors=0
unwaived=0
known=0
for id in $ids; do
  result=$(cut -f1 "$work/$id/result" 2> /dev/null || echo error)
  case $result in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    survived)
      survived=$((survived + 1))
      if grep -q $'\tknown issue: ' "$work/$id/result"; then
        known=$((known + 1))
      else
        grep -q $'\twaived: ' "$work/$id/result" || unwaived=$((unwaived + 1))
      fi
      ;;
    *) errors=$((errors + 1)) ;;
  esac
done
total=$(wc -w <<< "$ids")
waived_run=$((survived - known - unwaived))
echo "$total rows: $killed killed, $equivalent equivalent, $survived survived ($waived_run waived, $known listed as known issues, $unwaived unwaived), $errors errors"
status=0
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows of the table are waived, at most 2 may be"
  status=1
fi
if [ $unwaived -gt 0 ] || [ $errors -gt 0 ]; then
  echo "mutants: every selected mutant must be killed, proved equivalent, or survive with a waiver"
  status=1
fi
exit $status
