#!/bin/bash
# RTL of this tree against the RTL of a revision, proved by eqcheck both ways

set -euo pipefail

usage="usage: tools/equiv_rtl.sh REVISION BUILD TOP OUT_DIR LIBERTY BUDGET_S THREADS \"CLOCKS\" [FILE..]"
if [ $# -lt 8 ]; then
  echo "$usage" >&2
  exit 1
fi
revision=$1
build=$2
top=$3
out=$4
liberty=$5
budget=$6
threads=$7
clocks=$8
shift 8
extra_files=("$@")

# Modules kept as black boxes on both sides (EQUIV_BOXES), each compared at its pins
boxes=()
for module in ${EQUIV_BOXES:-}; do
  boxes+=(--blackbox "$module")
done
if [ ${#boxes[@]} -gt 0 ]; then
  boxes+=(--boxes-by-parameters)
fi

fail() {
  echo "equiv $build $top: $1"
  exit 1
}

commit=$(git rev-parse --verify --quiet "$revision^{commit}") ||
  fail "no commit named $revision"
test -f "rtl/$build.f" || fail "rtl/$build.f is missing"
for file in "${extra_files[@]}"; do
  test -f "$file" || fail "$file is missing"
done

# Sources of both sides
# One side is rtl/ of the named commit (rev) and the other a copy of this tree's rtl/ (tree).
# Extra files, such as wrappers that fix parameters, come from this tree for both sides, so
# that both read the same text around the modules under proof.
rm -rf "$out"
mkdir -p "$out/rev/src" "$out/tree/src"
git archive "$commit" rtl | tar -x -C "$out/rev/src"
cp -r rtl "$out/tree/src/"
test -f "$out/rev/src/rtl/$build.f" || fail "rtl/$build.f is missing at $commit"
for side in rev tree; do
  for file in "${extra_files[@]}"; do
    mkdir -p "$out/$side/src/$(dirname "$file")"
    cp "$file" "$out/$side/src/$file"
  done
done
echo "$commit" > "$out/rev/commit"

# Reference and netlist of each side
# Each side is written as a reference of word-level cells and synthesized with its stage
# files, which guide the proof of its netlist against the other side's reference. eqcheck
# takes no parameterized cell in the design it checks, so a reference cannot stand there.
for side in rev tree; do
  start=$(date +%s)
  if ! (cd "$out/$side/src" && gatesyn ref --top "$top" --language 1364-2005 \
    -f "rtl/$build.f" "${extra_files[@]}" ${boxes[@]+"${boxes[@]}"} --findings ../ref.found \
    -o ../ref.v > ../ref.log 2>&1); then
    tail -n 20 "$out/$side/ref.log"
    fail "the reference of the $side side could not be written"
  fi
  if ! (cd "$out/$side/src" && gatesyn --top "$top" --lib "$liberty" --same-polarity \
    --language 1364-2005 --threads "$threads" --stages ../stages -o ../net.v \
    -f "rtl/$build.f" "${extra_files[@]}" ${boxes[@]+"${boxes[@]}"} > ../synth.log 2>&1); then
    tail -n 20 "$out/$side/synth.log"
    fail "the $side side could not be synthesized"
  fi
  size=$(sed -n 's/.*\[FLOW-040\] \([0-9]* cells, [0-9]* of them registers\).*/\1/p' \
    "$out/$side/synth.log" | tail -n 1)
  echo "equiv $build $top: $side written and synthesized in $(($(date +%s) - start)) s, ${size:-size unknown}"
done

# Clocks of the top
clock_list=""
for clock in $clocks; do
  if grep -Eq "^ *input (\[[0-9]+:[0-9]+\] )?$clock;" "$out/rev/ref.v"; then
    clock_list="$clock_list${clock_list:+, }'$clock'"
  fi
done
echo "equiv $build $top: rev is $commit, clocks [$clock_list], boxes [${EQUIV_BOXES:-}]"

# One job each way
# Registers are free, as in the proof of the routed netlist, because synthesis drops
# constant and merged registers.
status=0
for pair in "rev tree" "tree rev"; do
  read -r golden candidate <<< "$pair"
  job=$golden-$candidate
  {
    echo "input_paths:"
    echo "  - ['$golden/ref.v', '$golden/ref.v.boxes']"
    echo "  - ['$candidate/net.v', '$golden/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "mode: replace"
    echo "golden_x: free"
    echo "liberty_files: ['$liberty']"
    echo "coarse_cells: true"
    if [ -n "$clock_list" ]; then echo "clock: [$clock_list]"; fi
    if [[ "$clock_list" == *,* ]]; then echo "control_rule: off"; fi
    echo "hints: ['$candidate/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: $job.json"
    echo "log_file: $job.log"
  } > "$out/$job.yaml"
  start=$(date +%s)
  rc=0
  (cd "$out" && timeout $((budget + 300)) eqcheck --config "$job.yaml" > "$job.run.log" 2>&1) || rc=$?
  seconds=$(($(date +%s) - start))
  verdict=$(sed -n 's/.*Verdict: //p' "$out/$job.run.log" | tail -n 1)
  if [ $rc -eq 0 ]; then
    echo "equiv $build $top: netlist of $candidate against the reference of $golden proved in $seconds s"
  else
    tail -n 5 "$out/$job.run.log"
    echo "equiv $build $top: netlist of $candidate against the reference of $golden not proved in $seconds s (exit $rc${verdict:+, $verdict})"
    status=1
  fi
done
exit $status
