#!/bin/bash
# Equivalence of a laid-out netlist and its RTL
#
# usage: tools/equiv.sh TOP FILE_LIST NETLIST STAGES WORK_DIR [THREADS]
# The reference is written by gatesyn ref with the macros as library cells,
# the stages of synthesis guide the search, and only exit 0 of eqcheck
# passes. eqcheck refuses inputs in its working folder and paths through
# symbolic links, so the inputs are copied one folder below a real path.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: tools/equiv.sh TOP FILE_LIST NETLIST STAGES WORK_DIR [THREADS]" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
work_dir=$5
threads=${6:-4}
budget_s=${EQUIV_BUDGET_S:-3600}
budget_gb=${EQUIV_RSS_GB:-8}

source "$(dirname "$0")/equiv_job.sh"

for input in "$file_list" "$netlist"; do
  [ -f "$input" ] || { echo "equiv: FAIL, $input is missing"; exit 1; }
done
[ -d "$stages" ] || { echo "equiv: FAIL, the synthesis stages $stages are missing"; exit 1; }

# Copy the inputs below a real working folder
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$netlist" "$work_dir/in/net.v"
cp -r "$stages" "$work_dir/in/stages"

# Write the reference
echo "equiv: writing the reference of $top"
gatesyn ref --top "$top" "${equiv_lib_args[@]}" -I rtl -f "$file_list" \
  -o "$work_dir/in/ref.v" --findings "$work_dir/in/findings.txt" >"$work_dir/ref.log" 2>&1 || {
  tail -20 "$work_dir/ref.log"
  echo "equiv: FAIL, the reference of $top was not written"
  exit 1
}

# Let values the source leaves open take any value
golden_x=$(equiv_golden_x "$work_dir/in/findings.txt")
if [ "$golden_x" = dont_care ]; then
  echo "equiv: the source leaves values open, see $work_dir/in/findings.txt"
fi

# Write the job
equiv_write_job "$work_dir" "$top" "$golden_x" "$threads" "$budget_s" "$budget_gb"

# Prove
echo "equiv: proving the netlist of $top equal to its RTL (budget ${budget_s} s, ${budget_gb} GB)"
status=0
(cd "$work_dir" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
tail -5 "$work_dir/run.log"
case $status in
  0) echo "equiv: PASS, $top is equivalent to its RTL" ;;
  1) echo "equiv: FAIL, $top differs from its RTL"; exit 1 ;;
  2) echo "equiv: FAIL, no answer for $top within the budget"; exit 1 ;;
  *) echo "equiv: FAIL, eqcheck exit $status on $top"; exit 1 ;;
esac
