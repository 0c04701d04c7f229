#!/usr/bin/env bash
# Equivalence proof of one mutant against the unchanged RTL of its module
# Usage: equiv.sh ID   with TABLE, PROOF_DIR and PROOF_TIMEOUT (seconds per miter task) taken from
# the environment
set -euo pipefail
table=${TABLE:-dv/mutants/table.tsv}
work=${PROOF_DIR:-build/mutant-proofs}
id=${1:?usage: equiv.sh ID}

IFS=$'\t' read -r _ file line _ _ _ old new _ _ < <(
  grep -v -e '^#' -e '^id'$'\t' -e '^$' "$table" | awk -F'\t' -v id="$id" '$1 == id'
)
if [ -z "${file:-}" ]; then
  echo "equiv: no row $id in $table"
  exit 1
fi
dir=$work/$id
module=$(basename "$file" .sv)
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

# A row with a miter of its own (dv/mutants/ID.sby) is proved against the unchanged module, with
# the copy renamed MODULE_mutant, and every task of the miter must end with status 0
if [ -f "dv/mutants/$id.sby" ]; then
  proof=$(cd "$dir" && pwd)
  sed -E "s/^module $module\b/module ${module}_mutant/" "$dir/$file" > "$proof/${module}_mutant.sv"
  if ! grep -q "^module ${module}_mutant\b" "$proof/${module}_mutant.sv"; then
    echo "equiv: no module $module in $file"
    exit 1
  fi
  tasks=$(cd dv/mutants && sby --dumptasks "$id.sby")
  if [ -z "$tasks" ]; then
    echo "equiv: dv/mutants/$id.sby names no tasks"
    exit 1
  fi
  status=0
  for task in $tasks; do
    if (cd dv/mutants && MUTANT_FILE=$proof/${module}_mutant.sv timeout "${PROOF_TIMEOUT:-300}" \
      sby -f -d "$proof/$task" "$id.sby" "$task") > "$proof/$task.log" 2>&1 &&
      grep -Eq 'DONE \((PASS|FAIL), rc=0\)' "$proof/$task.log"; then
      echo "$id $task: $(grep -Eo 'DONE \(.*\)' "$proof/$task.log" | tail -1)"
    else
      tail -20 "$proof/$task.log"
      echo "$id $task did not pass, see $proof/$task.log"
      status=1
    fi
  done
  if [ $status -eq 0 ]; then
    echo "$id equivalent: $module proved equal to its mutant by the miter of dv/mutants/$id.sby"
  fi
  exit $status
fi

# Both sides read the whole file list and keep the mutated module as the top
sources() {
  sed "s#^rtl/#$1/rtl/#" rtl/lcw.f | tr '\n' ' '
}
design() {
  echo "read_slang --top $module $(sources "$1")"
  echo "prep -top $module"
  echo "async2sync"
}
{
  echo "[gold]"
  design "$PWD"
  echo
  echo "[gate]"
  design "$PWD/$dir"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo "timeout 60"
  echo
  # Wide arithmetic that SAT cannot close in time goes to PDR, whose structural hashing
  # merges the logic the two designs share
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"

  # Nets of the row that must not cut the design, as they keep a relation to their drivers
  if [ -f "dv/mutants/$id.eqy" ]; then
    echo
    cat "dv/mutants/$id.eqy"
  fi
} > "$dir/$id.eqy"

cd "$dir"
eqy -f -j "${JOBS:-$(nproc)}" "$id.eqy" > eqy.log 2>&1 || true
if grep -q 'Successfully proved designs equivalent' eqy.log; then
  echo "$id equivalent: $module proved equal to its mutant"
else
  tail -20 eqy.log
  echo "$id not proved, see $dir/eqy.log"
  exit 1
fi
