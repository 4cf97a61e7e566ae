#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 -f FILELIST [-s SOURCE]... -t TOPLEVEL -m MODULE -o OUTDIR [-p PYTHONPATH] TEST..." >&2
  exit 2
}

filelist= top= module= out= pythonpath=
sources=()
while getopts "f:s:t:m:o:p:" option; do
  case $option in
    f) filelist=$OPTARG ;;
    s) sources+=("$OPTARG") ;;
    t) top=$OPTARG ;;
    m) module=$OPTARG ;;
    o) out=$OPTARG ;;
    p) pythonpath=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ -n "$filelist" ] && [ -n "$top" ] && [ -n "$module" ] && [ -n "$out" ] && [ $# -gt 0 ] || usage

command -v poppy >/dev/null || { echo "cocotb_sim: poppy is not installed" >&2; exit 1; }
command -v cocotb-config >/dev/null || { echo "cocotb_sim: cocotb is not installed" >&2; exit 1; }
[ -f "$filelist" ] || { echo "cocotb_sim: $filelist is missing" >&2; exit 1; }

vpi=$(cocotb-config --lib-name-path vpi icarus)
python_bin=$(cocotb-config --python-bin)
gpi_users="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
mkdir -p "$out/cache"

# poppy exits 0 when a cocotb test fails, so each test's results.xml decides
status=0
for test in "$@"; do
  dir=$out/$test
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "cocotb_sim: $test"
  rc=0
  COCOTB_TEST_MODULES=$module COCOTB_TOPLEVEL=$top COCOTB_TEST_FILTER="(^|[.])$test\$" \
    COCOTB_RESULTS_FILE=$dir/results.xml COCOTB_RANDOM_SEED=1 \
    PYGPI_PYTHON_BIN=$python_bin GPI_USERS=$gpi_users PYTHONPATH=$pythonpath${PYTHONPATH:+:$PYTHONPATH} \
    poppy sim -f "$filelist" "${sources[@]}" --top "$top" --timescale 1ns/1ps --cache "$out/cache" \
    --build-threads "${SIM_JOBS:-2}" -vpi "$vpi" >"$dir/sim.log" 2>&1 || rc=$?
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
  echo "cocotb_sim: $test $verdict (log $dir/sim.log)"
  [ "$verdict" = passed ] || status=1
done
exit $status
