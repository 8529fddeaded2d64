#!/bin/sh
# Collects the summary lines of the units laid out by tools/pnr.sh into one table.
# Usage: tools/pnr_summary.sh PNR_DIR UNIT...
dir=$1
shift
{
  echo "unit cells setup_wc hold_wc setup_bc hold_bc unrouted drc equivalence reset result"
  for unit in "$@"; do
    if [ -f "$dir/$unit/summary.txt" ]; then
      cat "$dir/$unit/summary.txt"
    else
      echo "$unit - - - - - - - none none FAILED"
    fi
  done
} | column -t > "$dir/summary.txt"
cat "$dir/summary.txt"
