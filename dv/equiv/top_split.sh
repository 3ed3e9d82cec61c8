#!/bin/bash
# hb_top against the RTL before its split into hb_engine and hb_repair
#
# usage: dv/equiv/top_split.sh [REVISION [STEP..]]
# REVISION defaults to d003b9d, the last commit with the lanes in hb_top. A step is a build
# (small, large8 or large), proved whole, or a build with ":boxed", proved with the units
# below kept as black boxes on both sides. The default steps are small, large8 and
# large:boxed. Every step runs even after one has failed.
#
# A boxed proof compares the boxes at their pins only. It covers the whole top only because
# the split left the text of these units alone, so every file of rtl/ but the four that the
# split wrote must be the same as at REVISION, and a boxed step fails otherwise.

set -uo pipefail
cd "$(dirname "$0")/../.." || exit 1

revision=${1:-d003b9d}
shift || true
steps=("$@")
if [ ${#steps[@]} -eq 0 ]; then
  steps=(small large8 large:boxed)
fi

units="hb_rst_sync hb_acc hb_sched hb_safe hb_seq hb_lane hb_log hb_fuse hb_rchain hb_bira_alloc"
split_files=(rtl/hb_top.v rtl/hb_engine.v rtl/repair/hb_repair.v rtl/common.f)

status=0
for step in "${steps[@]}"; do
  build=${step%%:*}
  boxes=""
  if [ "$step" != "$build" ]; then
    if [ "${step#*:}" != boxed ]; then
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

  start=$(date +%s)
  if make --no-print-directory equiv EQUIV_REF="$revision" EQUIV_BUILD="$build" EQUIV_TOP=hb_top \
    EQUIV_BOXES="$boxes"; then
    echo "top split $step: proved in $(($(date +%s) - start)) s"
  else
    echo "top split $step: not proved ($(($(date +%s) - start)) s)"
    status=1
  fi
done
exit $status
