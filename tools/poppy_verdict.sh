#!/bin/sh
# -----------------------------------------------------------------------------
# poppy_verdict.sh
# One testbench in Poppy with a mutant-run verdict
# -----------------------------------------------------------------------------
# Usage: poppy_verdict.sh NAME OUT_DIR SEED "DESIGN_MODULES" POPPY_ARGUMENTS...
#
# As poppy_run.sh, but only a failed assertion or a FAIL line of the testbench
# prints a FAIL line, which a mutant run counts as a kill. A missing simulator,
# a build error, a crash, a time-out or a missing PASS line print an ERROR line
# instead. Every outcome other than PASS exits 1.

name=$1
out=$2
seed=$3
modules=$4
shift 4

POPPY=${POPPY:-poppy}
LIMIT=${POPPY_TIME_LIMIT:-900}

error() {
  echo "ERROR test-4state-$name: $1"
  exit 1
}

mkdir -p "$out" || error "cannot make $out"
command -v "$POPPY" > /dev/null || error "simulator missing"

random_state=
for module in $modules; do
  grep -rqE "^module[[:space:]]+$module\b" rtl || error "no module $module in rtl"
  random_state="$random_state --two-state-module $module"
done
[ -z "$random_state" ] || random_state="--two-state=random:$seed $random_state"

# Run
timeout "$LIMIT" "$POPPY" sim --cache "$out/cache" --seed "$seed" $random_state "$@" \
  > "$out/run.log" 2>&1
status=$?

# Verdict
log=$out/run.log
[ $status -eq 124 ] && error "time-out after $LIMIT s ($log)"
if grep -qE "\[ProcAssertFail\]|^FAIL " "$log"; then
  grep -E "\[ProcAssertFail\]|^FAIL " "$log" | sort | uniq -c | head -10
  echo "FAIL test-4state-$name: failed assertion or check ($log)"
  exit 1
fi
[ $status -eq 0 ] || error "exit $status without a failed check ($log)"
grep "^PASS" "$log" || error "no PASS line ($log)"
echo "PASS test-4state-$name"
