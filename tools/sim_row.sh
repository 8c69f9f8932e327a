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

# One row on one core, compiled ahead of the run. Without a batch, poppy sim compiles while it
# runs on every core it finds, which costs about twice the CPU time when all job slots are busy.
status=0
poppy batch --plain --lanes "$work/row" --out "$work/out" -j 1 \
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
if [ "$status" -eq 0 ] && [ "$record" != "0 V EXIT status=0" ]; then
  echo "poppy batch exited with 0, but its record reads: ${record:-nothing}" >&2
  status=1
fi
exit "$status"
