#!/bin/bash
# hb_top against the RTL before its split into hb_engine and hb_repair
#
# usage: dv/equiv/top_split.sh [REVISION [STEP..]]
# REVISION defaults to d003b9d, the last commit with the lanes in hb_top. A step is a build
# (small, large8 or large) and a way to prove it:
#
#   BUILD         make equiv on the whole top
#   BUILD:boxed   make equiv with the units below kept as black boxes on both sides
#   BUILD:flat    Yosys on both tops flattened, with the names of the new parents stripped
#                 (top_split_flat.tcl)
#
# The default steps are small:boxed, large8:boxed, large:boxed, small:flat and large8:flat.
# Every step runs even after one has failed.
#
# A boxed proof compares the boxes at their pins only. It covers the whole top only because
# the split left the text of these units alone, so every file of rtl/ but the four that the
# split wrote must be the same as at REVISION, and a boxed step fails otherwise. The whole
# top under make equiv gave no answer on small and large8, because the checker found no
# partner for the registers whose flattened names changed, and the flat steps stand in for it.

set -uo pipefail
cd "$(dirname "$0")/../.." || exit 1

revision=${1:-d003b9d}
shift || true
steps=("$@")
if [ ${#steps[@]} -eq 0 ]; then
  steps=(small:boxed large8:boxed large:boxed small:flat large8:flat)
fi

units="hb_rst_sync hb_acc hb_sched hb_safe hb_seq hb_lane hb_log hb_fuse hb_rchain hb_bira_alloc"
split_files=(rtl/hb_top.v rtl/hb_engine.v rtl/repair/hb_repair.v rtl/common.f)

status=0
for step in "${steps[@]}"; do
  build=${step%%:*}
  way=${step#"$build"}
  way=${way#:}
  boxes=""
  start=$(date +%s)

  if [ "$way" = flat ]; then
    dir=build/equiv/${build}_hb_top_flat
    rm -rf "$dir"
    mkdir -p "$dir/rev"
    if ! git archive "$revision" rtl | tar -x -C "$dir/rev"; then
      echo "top split $step: no rtl/ at $revision"
      status=1
      continue
    fi
    if HB_BUILD=$build HB_GOLD=$dir/rev HB_GATE=$PWD \
      yosys -q -l "$dir/yosys.log" -c dv/equiv/top_split_flat.tcl > "$dir/yosys.out" 2>&1 &&
      grep -q "Equivalence successfully proven!" "$dir/yosys.log"; then
      echo "top split $step: proved in $(($(date +%s) - start)) s ($(grep -m 1 "\$equiv cells in equiv" "$dir/yosys.log" | sed 's/^ *//'))"
    else
      tail -n 5 "$dir/yosys.out"
      echo "top split $step: not proved ($(($(date +%s) - start)) s), see $dir/yosys.log"
      status=1
    fi
    continue
  fi

  if [ -n "$way" ]; then
    if [ "$way" != boxed ]; then
      echo "top split $step: unknown step"
      status=1
      continue
    fi
    excludes=()
    for file in "${split_files[@]}"; do
      excludes+=(":(exclude)$file")
    done
    if ! git diff --quiet "$revision" -- rtl "${excludes[@]}"; then
      echo "top split $step: rtl/ differs from $revision outside the split files"
      git diff --stat "$revision" -- rtl "${excludes[@]}"
      status=1
      continue
    fi
    boxes=$units
  fi

  if make --no-print-directory equiv EQUIV_REF="$revision" EQUIV_BUILD="$build" EQUIV_TOP=hb_top \
    EQUIV_BOXES="$boxes"; then
    echo "top split $step: proved in $(($(date +%s) - start)) s"
  else
    echo "top split $step: not proved ($(($(date +%s) - start)) s)"
    status=1
  fi
done
exit $status
