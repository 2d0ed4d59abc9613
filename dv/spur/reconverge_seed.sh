#!/usr/bin/env bash
# One seed of make reconverge: the harness with a step change, as one row of the table.
# Usage: reconverge_seed.sh HARNESS VARIANT SEED SAMPLES STEP_AT POLL_BEATS OUT_DIR TIMEOUT_S [OPTION...]
set -u

harness=$1
variant=$2
seed=$3
samples=$4
step_at=$5
poll=$6
out=$7
timeout_s=$8
shift 8

log=$out/$variant-$seed.log
trace=$out/trace-$variant-$seed.txt
row=$out/$variant-$seed.row
rm -f "$row" "$trace"

start=$(date +%s)
status=0
timeout "$timeout_s" "$harness" --variant "$variant" --seed "$seed" --samples "$samples" \
  --step-at "$step_at" --poll-beats "$poll" --no-dump --trace "$trace" "$@" > "$log" 2>&1 ||
  status=$?
seconds=$(($(date +%s) - start))

reason=""
if [ "$status" = 124 ]; then
  reason="timed out after $timeout_s s"
elif [ "$status" != 0 ]; then
  # A seed that is not back says so per type below
  reason=$(grep -m1 -E '^spur: FAIL: ' "$log" | sed 's/^spur: FAIL: //' | grep -v '^not back within')
  grep -q '^spur: FAIL: not back within' "$log" || reason=${reason:-"harness exit $status"}
fi

# Fields of a type: residual, samples and ms to come back, gears before, lowest and at the end,
# drops before and at the end. A type that did not come back says how close it got.
types="gain"
[ "$variant" = gos ] && types="gain skew"
fields=()
for type in gain skew; do
  line=$(grep -m1 "^recovery: $type " "$log")
  if [ "${types#*"$type"}" = "$types" ]; then
    fields+=(- - - - -)
    continue
  fi
  if [ -z "$line" ]; then
    fields+=(- - - - -)
    reason=${reason:-"no $type recovery line"}
    continue
  fi
  read -r _ _ residual limit back ms before lowest end closest final <<< "$line"
  fields+=("$residual" "$back" "$ms" "${before%/*}>$lowest>${end%/*}" "${before#*/}>${end#*/}")
  unit=ppm
  [ "$type" = skew ] && unit="ppm Ts"
  if [ "$back" = - ]; then
    reason="${reason:+$reason; }$type not back within $limit $unit: closest $closest, $final at the end"
  fi
done

verdict=PASS
[ -z "$reason" ] || verdict=FAIL
printf '%s\t' "$variant" "$seed" "$verdict" "$seconds" "${fields[@]}" > "$row"
printf '%s\n' "$reason" >> "$row"
[ "$verdict" = PASS ]
