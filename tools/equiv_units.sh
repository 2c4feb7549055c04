#!/bin/bash
# Equivalence of a synthesized netlist and its RTL, unit by unit
#
# usage: tools/equiv_units.sh TOP FILE_LIST NETLIST STAGES WORK_DIR [THREADS [UNIT..]]
# The units are the modules that synthesis kept below ill_ste_top. Each job
# holds the top levels and one unit, with the modules above it open and every
# other unit as a black box on both sides, so the wiring between the units is
# proved in every job and each unit in its own. The netlist must keep the
# units with the ports of their text (set_keep_hierarchy -in_place). Only
# exit 0 of eqcheck passes, and a unit without an answer fails.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: tools/equiv_units.sh TOP FILE_LIST NETLIST STAGES WORK_DIR [THREADS [UNIT..]]" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
work_dir=$5
threads=${6:-2}
budget_s=${EQUIV_BUDGET_S:-3600}
budget_gb=${EQUIV_RSS_GB:-8}
shift $(($# < 6 ? $# : 6))
core=ill_ste_top

source "$(dirname "$0")/equiv_job.sh"

for input in "$file_list" "$netlist"; do
  [ -f "$input" ] || { echo "equiv: FAIL, $input is missing"; exit 1; }
done
[ -d "$stages" ] || { echo "equiv: FAIL, the synthesis stages $stages are missing"; exit 1; }

# Find the units that synthesis kept
units=($(sed -n 's/^module \\\{0,1\}\([^ (]*\).*/\1/p' "$netlist" | grep -vxF -e "$top" -e "$core"))
grep -q "^module $core\b" "$netlist" && [ ${#units[@]} -gt 0 ] || {
  echo "equiv: FAIL, the netlist keeps no units below $core"
  exit 1
}
proved_units=("${units[@]}")
if [ $# -gt 0 ]; then
  proved_units=("$@")
fi
for unit in "${proved_units[@]}"; do
  [[ " ${units[*]} " == *" $unit "* ]] || { echo "equiv: FAIL, the netlist keeps no unit $unit"; exit 1; }
done

rm -rf "$work_dir"
mkdir -p "$work_dir"
work_dir=$(realpath "$work_dir")
stages=$(realpath "$stages")
results=$work_dir/results.tsv
printf "unit\tcells\tresult\tseconds\tgolden_x\tnote\n" >"$results"

# Check that every unit kept the ports of its text
# A unit that synthesis flattened or cut has no module of its name, or fewer
# ports than the RTL, and cannot be proved alone.
echo "equiv: checking the ports of ${#units[@]} units in $netlist"
top_args=()
for unit in "${units[@]}"; do
  top_args+=(--top "$unit")
done
gatesyn ports "${top_args[@]}" -I rtl -f "$file_list" -o "$work_dir/rtl_ports.json" \
  >"$work_dir/ports.log" 2>&1 || {
  tail -20 "$work_dir/ports.log"
  echo "equiv: FAIL, the ports of the units could not be read from the RTL"
  exit 1
}
python3 - "$work_dir/rtl_ports.json" "$netlist" "$work_dir/parents.txt" "${units[@]}" <<'PYTHON' || exit 1
import json
import re
import sys

rtl_ports = json.load(open(sys.argv[1]))["modules"]
text = open(sys.argv[2]).read()
units = sys.argv[4:]
status = 0

# List the kept module that holds each unit
with open(sys.argv[3], "w") as parents:
    for body in re.finditer(r"^module\s+\\?(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
        for unit in units:
            if re.search(r"^\s*\\?" + re.escape(unit) + r"\s", body.group(2), re.M):
                parents.write(f"{unit} {body.group(1)}\n")

for unit in units:
    header = re.search(r"^module\s+\\?" + re.escape(unit) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not header:
        print(f"equiv: FAIL, the netlist has no module {unit}")
        status = 1
        continue
    netlist_ports = set(re.findall(r"[\w$\\\[\].]+", header.group(1)))
    missing = [port for port in rtl_ports[unit]["ports"] if port not in netlist_ports]
    if missing:
        print(f"equiv: FAIL, {unit} lacks the ports {' '.join(missing[:8])} of its text")
        status = 1
if status:
    print("equiv: keep the units with the ports of their text (set_keep_hierarchy -in_place)")
sys.exit(status)
PYTHON

# Prove one unit with the others as black boxes
prove_unit() {
  local unit=$1
  local unit_dir=$work_dir/$unit
  # Leave the unit and the kept modules above it open, and box the rest
  local open=" $unit "
  local parent=$unit
  while parent=$(awk -v child="$parent" '$1 == child { print $2; exit }' "$work_dir/parents.txt") &&
    [ -n "$parent" ]; do
    open+="$parent "
  done
  local others=()
  local other
  for other in "${units[@]}"; do
    [[ "$open" == *" $other "* ]] || others+=("$other")
  done
  mkdir -p "$unit_dir/in"

  # Cut the other units out of the netlist
  awk -v boxes="${others[*]}" '
    BEGIN { count = split(boxes, names, " "); for (i = 1; i <= count; i++) box[names[i]] = 1 }
    /^module / { name = $2; sub(/\\/, "", name); sub(/[ (].*/, "", name); skip = (name in box) }
    !skip { print }
    /^endmodule/ { skip = 0 }
  ' "$netlist" >"$unit_dir/in/net.v"
  cp -al "$stages" "$unit_dir/in/stages" 2>/dev/null || cp -r "$stages" "$unit_dir/in/stages"

  # Count the cells of the unit
  local cells
  cells=$(gatesyn counts "${equiv_lib_args[@]}" --top "$unit" "$netlist" 2>/dev/null |
    awk '$3 == "cells" { print $1; exit }')
  cells=${cells:-unknown}

  # Write the reference with the same boxes
  local box_args=()
  for other in "${others[@]}"; do
    box_args+=(--blackbox "$other")
  done
  if ! gatesyn ref --top "$top" "${equiv_lib_args[@]}" "${box_args[@]}" -I rtl -f "$file_list" \
    -o "$unit_dir/in/ref.v" --findings "$unit_dir/in/findings.txt" >"$unit_dir/ref.log" 2>&1; then
    tail -20 "$unit_dir/ref.log"
    echo "equiv: FAIL, the reference of $unit was not written"
    printf "%s\t%s\t%s\t%s\t-\t-\n" "$unit" "$cells" "no reference" 0 >>"$results"
    return 1
  fi

  # Let values the source leaves open take any value
  local golden_x
  golden_x=$(equiv_golden_x "$unit_dir/in/findings.txt")
  equiv_write_job "$unit_dir" "$top" "$golden_x" "$threads" "$budget_s" "$budget_gb"

  echo "equiv: proving $unit ($cells cells, golden_x $golden_x, budget ${budget_s} s)"
  local start status=0 result
  start=$(date +%s)
  (cd "$unit_dir" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
  local seconds=$(($(date +%s) - start))
  case $status in
    0) result=proved ;;
    1) result="not equal" ;;
    2) result=undecided ;;
    *) result="eqcheck exit $status" ;;
  esac
  grep -m1 "Verdict" "$unit_dir/run.log" | cut -c1-400 | sed "s/^/equiv: $unit: /" || tail -3 "$unit_dir/run.log"

  # Note why a job ended without a pass
  local note=-
  if [ $status -ne 0 ] && [ -f "$unit_dir/report.json" ]; then
    note=$(python3 - "$unit_dir/report.json" <<'PYTHON' 2>/dev/null || echo -
import json
import sys

report = json.load(open(sys.argv[1]))
reasons = report.get("reasons") or [{"detail": report.get("why", "")}]
print(reasons[0]["detail"].split(":")[0][:80] or "-")
PYTHON
    )
  fi
  echo "equiv: $unit $result in $seconds s"
  printf "%s\t%s\t%s\t%s\t%s\t%s\n" "$unit" "$cells" "$result" "$seconds" "$golden_x" "$note" >>"$results"
  [ $status -eq 0 ]
}

failed=0
for unit in "${proved_units[@]}"; do
  prove_unit "$unit" || failed=1
done

# Print the table
echo "equiv: results of $top"
column -t -s $'\t' "$results"
if [ $failed -ne 0 ]; then
  echo "equiv: FAIL, not every unit of $top was proved"
  exit 1
fi
if [ ${#proved_units[@]} -lt ${#units[@]} ]; then
  echo "equiv: PASS, ${proved_units[*]} of $top equivalent to the RTL, the other units not checked"
else
  echo "equiv: PASS, every unit of $top and the wiring between them are equivalent to the RTL"
fi
