#!/usr/bin/env bash
# Prove a mutated copy of the RTL equal to the unchanged RTL through a gatesyn netlist
# usage: mutant_equiv.sh DIR TOP RTL_LIST MUTANT_LIST BUDGET
# TOP is the scope of the proof and MUTANT_LIST names the copy's files. BUDGET is eqcheck's
# wall time in seconds for each of the two checks. Synthesis takes the libraries, constraints
# and defines of syn/syn.mk, and JOBS threads. Exits 0 only when both checks exit 0.
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "usage: mutant_equiv.sh DIR TOP RTL_LIST MUTANT_LIST BUDGET" >&2
  exit 2
fi
dir=$1
top=$2
rtl_list=$3
mutant_list=$4
budget=$5
threads=${JOBS:-1}
export EQUIV_THREADS=$threads

setting() {
  make -s --no-print-directory -f syn/syn.mk --eval "lcw-setting: ; @echo \$($1)" lcw-setting
}
read -r -a libs <<< "$(setting SYN_LIBS)"
sdc=$(setting SYN_SDC)
defines=$(setting SYN_DEFINES)
dont_use=$(setting SYN_DONT_USE)
if [ ${#libs[@]} -eq 0 ] || [ -z "$sdc" ]; then
  echo "mutant_equiv: no libraries or constraints in syn/syn.mk"
  exit 2
fi

rm -rf "$dir"
mkdir -p "$dir/synth"

# The mutant's netlist, with the inner stages that guide eqcheck
start=$SECONDS
if ! gatesyn tools/synth.tcl top="$top" out="$dir/synth" list="$mutant_list" sdc="$sdc" \
  "libs=${libs[*]}" "dont_use=$dont_use" "define=$defines" stages=1 threads="$threads" \
  > "$dir/synth/synth.log" 2>&1; then
  echo "mutant_equiv: synthesis of $top failed, see $dir/synth/synth.log"
  exit 2
fi
echo "mutant_equiv: synthesis of $top took $((SECONDS - start)) s"

# The netlist against the unchanged RTL, which is the claim, then against the mutant's own RTL,
# which ties the netlist to the mutant, so that a fault of synthesis cannot pass a row
for check in golden mutant; do
  list=$rtl_list
  [ $check = golden ] || list=$mutant_list
  start=$SECONDS
  status=0
  tools/equiv.sh "$dir/$check" "$top" "$list" "$dir/synth/netlist.v" "$dir/synth/stages" \
    "$defines" "" "$budget" "${libs[@]}" || status=$?
  echo "mutant_equiv: eqcheck against the $check RTL exited $status after $((SECONDS - start)) s"
  if [ $status -ne 0 ]; then
    tail -5 "$dir/$check/check.log" 2> /dev/null || true
    exit 1
  fi
  grep -h 'Verdict' "$dir/$check/check.log" | sed 's/^.*\] //'
done
