#!/usr/bin/env bash
# Runs one cocotb test module on Poppy.
# usage: sim_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULES SEED FILELIST [PARAM=VALUE ...]
set -euo pipefail

if [[ ${SIM:-poppy} != poppy ]]; then
  echo "sim_cocotb.sh runs poppy, not $SIM" >&2
  exit 2
fi

build_dir=$1 toplevel=$2 modules=$3 seed=$4 filelist=$5
shift 5
params=()
for p in "$@"; do params+=(-G "$p"); done

root=$(cd "$(dirname "$0")/.." && pwd)
python_bin=$(command -v python3)
libpython=$("$python_bin" -m cocotb_tools.config --libpython)
entry=$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)
vpi=$(cocotb-config --lib-name-path vpi icarus)

mkdir -p "$build_dir"
cd "$build_dir"
rm -f results.xml sim.log
export COCOTB_TEST_MODULES=$modules
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$PWD/results.xml
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS="$libpython;$entry"
export PYTHONPATH=$root/dv:$root/dv/model:$root/dv/unit:$root/dv/top:${PYTHONPATH:-}
export RJEC_SIMULATOR=poppy

set +e
case $filelist in
  /*) ;;
  *) filelist=$root/$filelist ;;
esac
poppy sim -F "$filelist" "${params[@]}" --top "$toplevel" \
  --timescale 1ns/1ps -vpi "$vpi" --seed "$seed" \
  --two-state="random:$seed" --two-state-module "$toplevel" >sim.log 2>&1
echo $? >sim.rc
exit 0
