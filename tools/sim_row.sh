#!/usr/bin/env bash
# One simulation as a poppy batch of one row: <file list> <top> <seed> [plusargs and options]
set -u -o pipefail

list=$1
top=$2
seed=$3
shift 3

# Plusargs make the row, every other word goes to the batch
plusargs=()
options=()
for word in "$@"; do
  case $word in
    +*) plusargs+=("$word") ;;
    *) options+=("$word") ;;
  esac
done

work=$(mktemp -d "${TMPDIR:-/tmp}/blx_sim.XXXXXX")
trap 'rm -rf "$work"' EXIT
trap 'exit 143' TERM INT

# poppy refuses an empty row. A bare "+" is a plusarg that no $test$plusargs or $value$plusargs of
# the testbenches matches, and it leaves the output unchanged.
if [ ${#plusargs[@]} -eq 0 ]; then
  plusargs=(+)
fi
echo "${plusargs[*]}" > "$work/row"

# One row on one core, compiled before it starts. The batch's own limit of a row (600 s unless
# given) is set out of reach, so that only the caller's wall-clock limit ends a run. A row that
# calls $system is refused, which fails the run, so such a test must run in place.
status=0
poppy batch --plain --timeout 1000000 --lanes "$work/row" --out "$work/out" -j 1 \
  -f "$list" --top "$top" --seed "$seed" ${options[@]+"${options[@]}"} > "$work/batch.log" 2>&1 || status=$?

row=$work/out/rows/0
if [ ! -f "$row/stdout" ]; then
  cat "$work/batch.log"
  echo "poppy batch ran no row (exit $status)"
  exit 1
fi
cat "$row/stdout"
cat "$row/stderr" >&2

# A pass also needs the row's own record to say that it ended with 0
record=$(cat "$work/out/records.txt" 2> /dev/null)
if [ "$record" != "0 V EXIT status=0" ]; then
  echo "poppy batch record of the row: ${record:-none}" >&2
  [ "$status" -ne 0 ] || status=1
fi
exit "$status"
