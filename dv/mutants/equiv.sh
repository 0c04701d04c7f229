#!/usr/bin/env bash
# Equivalence proof of one mutant against the unchanged RTL, through a miter of its own or a
# netlist of its scope
# Usage: equiv.sh ID   with TABLE, PROOF_DIR, PROOF_BUDGET, PROOF_TIMEOUT (seconds per miter task)
# and PROOF_JOBS (miter tasks at once, 2 unless set) taken from the environment
set -euo pipefail
table=${TABLE:-dv/mutants/table.tsv}
scopes=dv/mutants/scopes.tsv
work=${PROOF_DIR:-build/mutant-proofs}
budget=${PROOF_BUDGET:-1200}
id=${1:?usage: equiv.sh ID}

# A file of comments alone has no rows, which is not an error
rows() {
  grep -v -e '^#' -e '^id'$'\t' -e '^$' "$1" || [ $? -eq 1 ]
}

IFS=$'\t' read -r _ file line _ _ _ old new _ _ < <(rows "$table" | awk -F'\t' -v id="$id" '$1 == id')
if [ -z "${file:-}" ]; then
  echo "equiv: no row $id in $table"
  exit 1
fi

# The row's own module, unless the scopes file names an enclosing one
scope=$(rows "$scopes" | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
scope=${scope:-$(basename "$file" .sv)}

dir=$work/$id
rm -rf "$dir"
mkdir -p "$dir"
cp -r rtl "$dir/rtl"

# Apply the row as run.sh does
current=$(sed -n "${line}p" "$file")
indent=${current%%[![:space:]]*}
if [ "$(tr -s ' ' <<< "${current#"$indent"}")" != "$(tr -s ' ' <<< "$old")" ]; then
  echo "equiv: line $line of $file does not read as the table's old text"
  exit 1
fi
NEW_LINE=$indent$new awk -v number="$line" 'FNR == number { print ENVIRON["NEW_LINE"]; next } 1' \
  "$file" > "$dir/$file"
sed "s#^rtl/#$dir/rtl/#" rtl/lcw.f > "$dir/lcw.f"

# A row with a miter of its own (dv/mutants/ID.sby) is proved against the unchanged module, with
# the copy renamed MODULE_mutant, and every task of the miter must end with status 0. When the
# scopes file names an enclosing module, that module gets a copy too, SCOPE_mutant, which
# instantiates MODULE_mutant in place of MODULE.
if [ -f "dv/mutants/$id.sby" ]; then
  module=$(basename "$file" .sv)
  proof=$(cd "$dir" && pwd)
  sed -E "s/^module $module\b/module ${module}_mutant/" "$dir/$file" > "$proof/${module}_mutant.sv"
  if ! grep -q "^module ${module}_mutant\b" "$proof/${module}_mutant.sv"; then
    echo "equiv: no module $module in $file"
    exit 1
  fi
  scope_file=
  if [ "$scope" != "$module" ]; then
    scope_file=$proof/${scope}_mutant.sv
    sed -E "s/^module $scope\b/module ${scope}_mutant/; s/^([[:space:]]*)$module([[:space:]])/\1${module}_mutant\2/" \
      "rtl/$scope.sv" > "$scope_file"
    if ! grep -q "^module ${scope}_mutant\b" "$scope_file" ||
      ! grep -Eq "^[[:space:]]*${module}_mutant[[:space:]]" "$scope_file"; then
      echo "equiv: no module $scope instantiating $module in rtl/$scope.sv"
      exit 1
    fi
  fi
  tasks=$(cd dv/mutants && sby --dumptasks "$id.sby")
  if [ -z "$tasks" ]; then
    echo "equiv: dv/mutants/$id.sby names no tasks"
    exit 1
  fi
  # Tasks run PROOF_JOBS at a time, each under its own time-out, and report in the order of the file
  run_task() {
    local task=$1
    if (cd dv/mutants && MUTANT_FILE=$proof/${module}_mutant.sv SCOPE_FILE=$scope_file \
      timeout "${PROOF_TIMEOUT:-600}" sby -f -d "$proof/$task" "$id.sby" "$task") \
      > "$proof/$task.log" 2>&1 &&
      grep -Eq 'DONE \((PASS|FAIL), rc=0\)' "$proof/$task.log"; then
      echo "$id $task: $(grep -Eo 'DONE \(.*\)' "$proof/$task.log" | tail -1)" > "$proof/$task.passed"
    else
      {
        tail -20 "$proof/$task.log"
        echo "$id $task did not pass, see $proof/$task.log"
      } > "$proof/$task.failed"
    fi
  }
  for task in $tasks; do
    while [ "$(jobs -pr | wc -l)" -ge "${PROOF_JOBS:-2}" ]; do
      wait -n || true
    done
    run_task "$task" &
  done
  wait
  status=0
  for task in $tasks; do
    if [ -f "$proof/$task.passed" ]; then
      cat "$proof/$task.passed"
    elif [ -f "$proof/$task.failed" ]; then
      cat "$proof/$task.failed"
      status=1
    else
      echo "$id $task gave no result"
      status=1
    fi
  done
  if [ $status -eq 0 ]; then
    echo "$id equivalent: every task of dv/mutants/$id.sby ended as expected"
  fi
  exit $status
fi

# Synthesis of the scope from the copy, then two checks of that netlist, against the unchanged
# RTL and against the copy. The limit covers all three steps, and only exit 0 is a proof.
limit=$((3 * budget))
status=0
timeout "$limit" tools/mutant_equiv.sh "$dir/check" "$scope" rtl/lcw.f "$dir/lcw.f" "$budget" ||
  status=$?
if [ $status -eq 0 ]; then
  echo "$id equivalent: $scope proved equal to its mutant"
elif [ $status -eq 124 ]; then
  echo "$id not proved: ran past ${limit}s"
  exit 1
else
  echo "$id not proved (status $status), see $dir/check"
  exit 1
fi
