#!/usr/bin/env bash
# One line per layout run folder (build/pnr/NAME) from the flow's reports.
# A missing report, an unrouted net, a DRC violation or a negative slack at
# either corner fails the run.
set -uo pipefail

fail=0
for work in "$@"; do
  name=$(basename "$work")
  reports=$work/reports/asap7/$name/base
  summary=$reports/6_summary.rpt
  drc=$reports/5_route_drc.rpt

  if [ ! -s "$work/run.txt" ]; then
    echo "$name: FAILED, no run.txt"
    fail=1
    continue
  fi
  read -r unit params <"$work/run.txt"
  label="$unit${params:+ ($params)}"
  seconds=$(cat "$work/seconds.txt" 2>/dev/null || echo "?")
  # one figure per flow call, and time(1) puts an exit status line before the
  # figure of a call that fails
  peak=$(awk '/^[0-9]+$/ && $1 > kb {kb = $1} END {if (kb) printf "%.1f", kb / 1048576}' \
    "$work/peak_kb.txt" 2>/dev/null)
  usage="${seconds} s, peak ${peak:-?} GB"

  missing=()
  [ -f "$drc" ] || missing+=(5_route_drc.rpt)
  [ -s "$summary" ] || missing+=(6_summary.rpt)
  for key in "slack WC " "slack BC " "cells " "nets "; do
    [ -s "$summary" ] && ! grep -q "^$key" "$summary" && missing+=("$key")
  done
  if [ ${#missing[@]} -gt 0 ]; then
    stage=$(ls "$work/logs/asap7/$name/base" 2>/dev/null | tail -n 1)
    echo "$name: $label FAILED, missing ${missing[*]}, last log ${stage:-none}, $usage"
    fail=1
    continue
  fi

  violations=$(grep -c "violation type" "$drc")
  cells=$(awk '$1 == "cells" {print $2}' "$summary")
  read -r nets unrouted < <(awk '$1 == "nets" {print $2, $4}' "$summary")
  read -r wc_setup wc_hold < <(awk '$2 == "WC" {print $4, $6}' "$summary")
  read -r bc_setup bc_hold < <(awk '$2 == "BC" {print $4, $6}' "$summary")

  verdict=pass
  if [ "$unrouted" -ne 0 ] || [ "$violations" -ne 0 ] ||
    awk -v a="$wc_setup" -v b="$wc_hold" -v c="$bc_setup" -v d="$bc_hold" \
      'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }'; then
    verdict=FAILED
    fail=1
  fi
  echo "$name: $label $verdict, $cells cells, $unrouted of $nets nets unrouted," \
    "$violations DRC, WC setup $wc_setup hold $wc_hold ps, BC setup $bc_setup hold $bc_hold ps, $usage"
done
exit $fail
