#!/usr/bin/env bash
# Equivalence proof of one mutant against the unchanged RTL, through a netlist of its scope
# Usage: equiv.sh ID   with TABLE, PROOF_DIR, PROOF_BUDGET and JOBS taken from the environment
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
