#!/usr/bin/env bash
# One seed of make spurs: the harness, then the spur figures of its dumps, as one row of the table.
# Usage: spur_seed.sh HARNESS VARIANT SEED SAMPLES CHECKPOINT LIMIT OUT_DIR TIMEOUT_S [OPTION...]
# CHECKPOINT 0 takes no record on the way. A seed named floor runs without mismatch and loops.
set -u

harness=$1
variant=$2
seed=$3
samples=$4
checkpoint=$5
limit=$6
out=$7
timeout_s=$8
shift 8

log=$out/$variant-$seed.log
dump=$out/dump-$variant-$seed.txt
early=$out/dump-$variant-$seed-checkpoint.txt
row=$out/$variant-$seed.row
rm -f "$dump" "$early" "$row"

options=(--variant "$variant" --samples "$samples" --dump "$dump")
if [ "$seed" = floor ]; then
  options+=(--seed 1 --no-loops --gain 0 --offset 0 --skew 0)
else
  options+=(--seed "$seed")
fi
if [ "$checkpoint" != 0 ]; then
  options+=(--checkpoint "$checkpoint" --checkpoint-dump "$early")
fi

start=$(date +%s)
status=0
timeout "$timeout_s" "$harness" "${options[@]}" "$@" > "$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))

reason=""
if [ "$status" = 124 ]; then
  reason="timed out after $timeout_s s"
elif [ "$status" != 0 ]; then
  reason=$(grep -m1 -E '^spur: FAIL: ' "$log" | sed 's/^spur: FAIL: //')
  reason=${reason:-"harness exit $status"}
fi

# Figures of one dump: image and offset of one record, image and offset of the average, and the
# exit status of spur.py (0 pass, 1 above the limit, 2 not measured)
measure() {
  local file=$1 text spur_status=0
  if [ ! -s "$file" ]; then
    echo "- - - - 2"
    return
  fi
  local tones
  tones=$(sed -n 's/^# tones //p' "$file")
  text=$(python3 "$(dirname "$0")/../model/spur.py" "$file" --limit "$limit" \
    ${tones:+--tones "$tones"} 2>&1) || spur_status=$?
  printf '%s\n' "== $(basename "$file")" "$text" >> "$log"
  local values=()
  for prefix in "one record" "average of [0-9]*"; do
    for kind in image offset; do
      value=$(printf '%s\n' "$text" |
        sed -n "s/^$prefix: worst $kind spur: \(-\?[0-9.]*\) dBc.*/\1/p")
      values+=("${value:--}")
    done
  done
  for value in "${values[@]}"; do
    [ "$value" != - ] || spur_status=2
  done
  echo "${values[*]} $spur_status"
}

read -r early_image early_offset early_image16 early_offset16 early_status <<< "- - - - 0"
if [ "$checkpoint" != 0 ]; then
  read -r early_image early_offset early_image16 early_offset16 early_status < <(measure "$early")
  if [ "$early_status" = 2 ]; then
    reason=${reason:-"figures after $checkpoint samples not measured"}
  fi
fi
read -r image offset image16 offset16 final_status < <(measure "$dump")
if [ "$final_status" = 2 ]; then
  reason=${reason:-"figures after $samples samples not measured"}
fi
figure="-"
if [ "$image16" != - ] && [ "$offset16" != - ]; then
  figure=$(printf '%s\n%s\n' "$image16" "$offset16" | sort -g | tail -1)
fi

# GOS is held to the limit on the averaged figure at the end, GO and the floor are only reported
if [ -n "$reason" ]; then
  verdict=FAIL
elif [ "$variant" = go ] || [ "$seed" = floor ]; then
  verdict=REPORT
elif [ "$final_status" = 0 ]; then
  verdict=PASS
else
  verdict=FAIL
  reason="above $limit dBc"
fi

speed=$(sed -n 's/^spur: .* converter cycles in .* s, \([0-9]*\) cycles\/s$/\1/p' "$log")
locks=$(sed -n 's/^spur: first lock in samples, LOOP_SUMMARY poll every [0-9]* beats: //p' "$log" |
  sed -e 's/offset /o=/' -e 's/gain /g=/' -e 's/skew /s=/' -e 's/ /,/g')
printf '%s\t' "$variant" "$seed" "$verdict" "$seconds" "${speed:--}" "$early_image" "$early_offset" \
  "$early_image16" "$early_offset16" "$image" "$offset" "$image16" "$offset16" "$figure" \
  "${locks:--}" > "$row"
printf '%s\n' "${reason:-}" >> "$row"
[ "$verdict" != FAIL ]
