#!/usr/bin/env bash
# One seed of make spurs: the harness, then the spur figure of its dump, as one row of the table.
# Usage: spur_seed.sh HARNESS VARIANT SEED SAMPLES LIMIT OUT_DIR TIMEOUT_S
set -u

harness=$1
variant=$2
seed=$3
samples=$4
limit=$5
out=$6
timeout_s=$7

log=$out/$variant-$seed.log
dump=$out/dump-$variant-$seed.txt
row=$out/$variant-$seed.row
rm -f "$dump" "$row"

start=$(date +%s)
status=0
timeout "$timeout_s" "$harness" --variant "$variant" --seed "$seed" --samples "$samples" \
  --dump "$dump" > "$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))

reason=""
if [ "$status" = 124 ]; then
  reason="timed out after $timeout_s s"
elif [ "$status" != 0 ]; then
  reason=$(grep -m1 -E '^spur: FAIL: ' "$log" | sed 's/^spur: FAIL: //')
  reason=${reason:-"harness exit $status"}
elif [ ! -s "$dump" ]; then
  reason="no dump"
fi

# The spur figure, even of a run that failed after its dump was written
image="-"
offset="-"
figure="-"
spur_status=2
if [ -s "$dump" ]; then
  tones=$(sed -n 's/^# tones //p' "$dump")
  spur_status=0
  python3 "$(dirname "$0")/../model/spur.py" "$dump" --limit "$limit" ${tones:+--tones "$tones"} \
    >> "$log" 2>&1 || spur_status=$?
  image=$(sed -n 's/^worst image spur: \(-\?[0-9.]*\) dBc.*/\1/p' "$log")
  offset=$(sed -n 's/^worst offset spur: \(-\?[0-9.]*\) dBc.*/\1/p' "$log")
  figure=$(sed -n 's/^worst interleaving spur: \(-\?[0-9.]*\) dBc.*/\1/p' "$log")
  if [ -z "$figure" ] || [ "$spur_status" -gt 1 ]; then
    reason=${reason:-"spur figure not parsed (exit $spur_status)"}
    image=${image:--}
    offset=${offset:--}
    figure="-"
  fi
fi

# GOS is held to the limit, GO is only reported
if [ -n "$reason" ]; then
  verdict=FAIL
elif [ "$variant" = go ]; then
  verdict=REPORT
elif [ "$spur_status" = 0 ]; then
  verdict=PASS
else
  verdict=FAIL
  reason="above $limit dBc"
fi

speed=$(sed -n 's/^spur: .* converter cycles in .* s, \([0-9]*\) cycles\/s$/\1/p' "$log")
locks=$(sed -n 's/^spur: first lock in samples, LOOP_SUMMARY poll every [0-9]* beats: //p' "$log" |
  sed -e 's/offset /o=/' -e 's/gain /g=/' -e 's/skew /s=/' -e 's/ /,/g')
printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$variant" "$seed" "$verdict" "$seconds" \
  "${speed:--}" "$image" "$offset" "$figure" "${locks:--}" "${reason:-}" > "$row"
[ "$verdict" != FAIL ]
