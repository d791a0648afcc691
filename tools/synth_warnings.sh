#!/bin/sh
# -----------------------------------------------------------------------------
# synth_warnings.sh
# Synthesis warnings of one unit against the waiver list
# -----------------------------------------------------------------------------
# Usage: synth_warnings.sh LOG UNIT WAIVERS
# Exits 1 when the log holds a read past an end (SV-276) or constant register
# bits (FLOW-050) that the waiver list does not name, or a line of either
# that cannot be parsed.

log=$1
unit=$2
waivers=$3

[ -f "$log" ] || { echo "FAIL synth-$unit: no $log"; exit 1; }
[ -f "$waivers" ] || { echo "FAIL synth-$unit: no $waivers"; exit 1; }

# Subject of each line: file and array of a read, bit count of the constants
subjects=$(awk -v unit="$unit" '
  /\[SV-276\]/ {
    if (match($0, /\] [^ :]+:[0-9]+: this read of [^ ]+ /)) {
      split(substr($0, RSTART + 2, RLENGTH - 3), word, " ")
      sub(/:[0-9]+:$/, "", word[1])
      print "SV-276\t" word[1] " " word[5]
    } else {
      print "UNPARSED\t" $0
    }
  }
  /\[FLOW-050\]/ {
    if (match($0, /\] [0-9]+ register bits? (is|are) constants?/)) {
      split(substr($0, RSTART + 2, RLENGTH - 2), word, " ")
      print "FLOW-050\t" word[1] " bits"
    } else {
      print "UNPARSED\t" $0
    }
  }' "$log")

[ -n "$subjects" ] || exit 0

failed=$(echo "$subjects" | while IFS="$(printf '\t')" read -r code subject; do
  if [ "$code" = UNPARSED ]; then
    echo "FAIL synth-$unit: unparsed line: $subject" >&2
    echo 1
  elif awk -F'\t' -v unit="$unit" -v code="$code" -v subject="$subject" '
         $1 == unit && $2 == code && $3 == subject { found = 1 }
         END { exit !found }' "$waivers"; then
    echo "WAIVED synth-$unit: $code $subject" >&2
  else
    echo "FAIL synth-$unit: $code $subject is not in the waiver list" >&2
    echo 1
  fi
done)

[ -z "$failed" ] || exit 1
exit 0
