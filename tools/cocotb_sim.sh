#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 -f FILELIST [-s SOURCE]... -t TOPLEVEL -m MODULE -o OUTDIR [-p PYTHONPATH] [-j JOBS] [-x KNOWN]... TEST..." >&2
  exit 2
}

filelist= top= module= out= pythonpath= jobs=1
sources=()
known=()
while getopts "f:s:t:m:o:p:j:x:" option; do
  case $option in
    f) filelist=$OPTARG ;;
    s) sources+=("$OPTARG") ;;
    t) top=$OPTARG ;;
    m) module=$OPTARG ;;
    o) out=$OPTARG ;;
    p) pythonpath=$OPTARG ;;
    j) jobs=$OPTARG ;;
    x) known+=("$OPTARG") ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ -n "$filelist" ] && [ -n "$top" ] && [ -n "$module" ] && [ -n "$out" ] && [ $# -gt 0 ] || usage
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || usage

command -v poppy >/dev/null || { echo "cocotb_sim: poppy is not installed" >&2; exit 1; }
command -v cocotb-config >/dev/null || { echo "cocotb_sim: cocotb is not installed" >&2; exit 1; }
[ -f "$filelist" ] || { echo "cocotb_sim: $filelist is missing" >&2; exit 1; }

export filelist top module out pythonpath
export COCOTB_SIM_SOURCES="${sources[*]}"
export COCOTB_SIM_VPI=$(cocotb-config --lib-name-path vpi icarus)
export COCOTB_SIM_PYTHON=$(cocotb-config --python-bin)
export COCOTB_SIM_GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
mkdir -p "$out"

# poppy exits 0 when a cocotb test fails, so each test's results.xml decides
run_one() {
  local test=$1 cache=$2
  local dir=$out/$test rc=0 verdict
  rm -rf "$dir"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  COCOTB_TEST_MODULES=$module COCOTB_TOPLEVEL=$top COCOTB_TEST_FILTER="(^|[.])$test\$" \
    COCOTB_RESULTS_FILE=$dir/results.xml COCOTB_RANDOM_SEED=1 \
    PYGPI_PYTHON_BIN=$COCOTB_SIM_PYTHON GPI_USERS=$COCOTB_SIM_GPI_USERS \
    PYTHONPATH=$pythonpath${PYTHONPATH:+:$PYTHONPATH} \
    poppy sim -f "$filelist" $COCOTB_SIM_SOURCES --top "$top" --timescale 1ns/1ps --cache "$cache" \
    --build-threads "${SIM_JOBS:-2}" -vpi "$COCOTB_SIM_VPI" >"$dir/sim.log" 2>&1 || rc=$?
  verdict=$(python3 - "$dir/results.xml" "$test" <<'PY'
import sys
import xml.etree.ElementTree as ElementTree

path, name = sys.argv[1], sys.argv[2]
try:
    cases = list(ElementTree.parse(path).iter("testcase"))
except (OSError, ElementTree.ParseError) as error:
    print(f"no results ({error})")
    sys.exit(0)
ran = [case for case in cases if case.get("name") == name]
failed = [case for case in ran if case.find("failure") is not None or case.find("error") is not None]
skipped = [case for case in ran if case.find("skipped") is not None]
if not ran:
    print("did not run")
elif failed or skipped:
    print("failed" if failed else "skipped")
else:
    print("passed")
PY
)
  if [ "$rc" -ne 0 ] && [ "$verdict" = passed ]; then
    errors=$(grep -c '^ERROR' "$dir/sim.log" || true)
    verdict="simulator exit $rc, $errors error lines, first: $(grep -m1 '^ERROR' "$dir/sim.log" || true)"
  fi
  echo "$verdict" >"$dir/verdict"
  echo "cocotb_sim: $test $verdict (log $dir/sim.log)"
}
export -f run_one

# the first test builds the model, and every parallel slot then runs on its own copy of the cache
start=$(date +%s)
rm -rf "$out"/cache*
mkdir -p "$out/cache"
run_one "$1" "$out/cache"
if [ $# -gt 1 ]; then
  for slot in $(seq 0 $((jobs - 1))); do
    cp -r "$out/cache" "$out/cache.$slot"
  done
  printf '%s\n' "${@:2}" | xargs -P "$jobs" --process-slot-var=COCOTB_SIM_SLOT -I{} \
    bash -c 'run_one "$1" "$out/cache.$COCOTB_SIM_SLOT"' _ {}
fi

status=0 passed=0 failed=0 expected=0
for test in "$@"; do
  verdict=$(cat "$out/$test/verdict" 2>/dev/null || echo "no verdict")
  if [ "$verdict" = passed ]; then
    passed=$((passed + 1))
  elif [[ " ${known[*]} " == *" $test "* ]]; then
    expected=$((expected + 1))
    echo "cocotb_sim: $test $verdict, a known issue"
  else
    failed=$((failed + 1))
    status=1
  fi
done
echo "cocotb_sim: $passed passed, $failed failed, $expected known issues in $(($(date +%s) - start)) s"
exit $status
