#!/usr/bin/env bash
# Prints the layout figures of one unit and fails on a missing or failing one
set -euo pipefail
unit=$1
logs=$2

read -r nets drc cells area < <(jq -r -s \
  '[.[0].detailedroute__route__net, .[0].detailedroute__route__drc_errors,
    .[1].finish__design__instance__count, .[1].finish__design__instance__area] | map(tostring) | join(" ")' \
  "$logs/5_2_route.json" "$logs/6_report.json")
read -r wc_setup wc_hold < <(sed -n 's/^corner WC setup \([^ ]*\) hold \([^ ]*\)$/\1 \2/p' "$logs/7_corners.log")
read -r bc_setup bc_hold < <(sed -n 's/^corner BC setup \([^ ]*\) hold \([^ ]*\)$/\1 \2/p' "$logs/7_corners.log")

echo "tn_$unit: nets $nets, DRC $drc, WC setup $wc_setup hold $wc_hold, BC setup $bc_setup hold $bc_hold, cells $cells, area $area"

for name in nets drc cells area wc_setup wc_hold bc_setup bc_hold; do
  if [[ ! ${!name:-} =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "tn_$unit: no value for $name" >&2
    exit 1
  fi
done
awk -v nets="$nets" -v drc="$drc" -v slack="$wc_setup $wc_hold $bc_setup $bc_hold" 'BEGIN {
  split(slack, value, " ")
  ok = nets > 0 && drc == 0
  for (i = 1; i <= 4; i++) ok = ok && value[i] >= 0
  exit !ok
}'
