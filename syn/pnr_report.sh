#!/usr/bin/env bash
# Sign-off table of laid-out units, failing on anything missing or unmet
set -euo pipefail

[ $# -ge 2 ] || { echo "usage: pnr_report.sh BUILD_FOLDER VARIANT..." >&2; exit 1; }
build=$1
shift

keys=(cells macros area_um2 utilization_percent unrouted_nets route_drc_errors
  setup_wc_slack_ps hold_wc_slack_ps setup_bc_slack_ps hold_bc_slack_ps
  output_setup_wc_slack_ps output_hold_wc_slack_ps output_setup_bc_slack_ps output_hold_bc_slack_ps)
problems=()

printf '%-14s' variant
printf ' %s' "${keys[@]}"
printf '\n'
for variant in "$@"; do
  summary=$build/pnr_$variant.summary
  if [ ! -s "$summary" ]; then
    problems+=("$variant has no summary, so its flow or its checks did not finish")
    continue
  fi
  printf '%-14s' "$variant"
  for key in "${keys[@]}"; do
    found=$(sed -n "s/^$key //p" "$summary")
    printf ' %s' "${found:-missing}"
    if [ -z "$found" ]; then
      problems+=("$variant has no $key line")
    elif ! [[ $found =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      problems+=("$variant has $key '$found', not a number")
    elif [[ $key == unrouted_nets || $key == route_drc_errors ]] && [ "$found" != 0 ]; then
      problems+=("$variant has $key $found")
    elif [[ $key == *_slack_ps ]] && ! awk -v slack="$found" 'BEGIN { exit !(slack >= 0) }'; then
      problems+=("$variant has $key $found")
    fi
  done
  printf '\n'
done
for problem in "${problems[@]}"; do
  echo "pnr_report: $problem" >&2
done
[ ${#problems[@]} -eq 0 ]
