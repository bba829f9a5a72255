#!/usr/bin/env bash
# Sign-off table of laid-out units, failing on anything missing or unmet
set -euo pipefail

[ $# -ge 2 ] || { echo "usage: pnr_report.sh BUILD_FOLDER VARIANT..." >&2; exit 1; }
build=$1
shift

keys=(cells macros area_um2 utilization_percent unrouted_nets route_drc_errors
  setup_wc_slack_ps hold_wc_slack_ps setup_bc_slack_ps hold_bc_slack_ps)
verdict=0

printf '%-14s' variant
printf ' %s' "${keys[@]}"
printf '\n'
for variant in "$@"; do
  summary=$build/pnr_$variant.summary
  if [ ! -s "$summary" ]; then
    echo "pnr_report: $variant has no summary, so its flow or its checks did not finish" >&2
    verdict=1
    continue
  fi
  printf '%-14s' "$variant"
  for key in "${keys[@]}"; do
    found=$(sed -n "s/^$key //p" "$summary")
    printf ' %s' "${found:-missing}"
    if [ -z "$found" ]; then
      echo "pnr_report: $variant has no $key line" >&2
      verdict=1
    elif ! [[ $found =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "pnr_report: $variant has $key '$found', not a number" >&2
      verdict=1
    elif [[ $key == unrouted_nets || $key == route_drc_errors ]] && [ "$found" != 0 ]; then
      echo "pnr_report: $variant has $key $found" >&2
      verdict=1
    elif [[ $key == *_slack_ps ]] && ! awk -v slack="$found" 'BEGIN { exit !(slack >= 0) }'; then
      echo "pnr_report: $variant has $key $found" >&2
      verdict=1
    fi
  done
  printf '\n'
done
exit $verdict
