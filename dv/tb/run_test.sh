#!/usr/bin/env bash
# usage: run_test.sh <binary> <test> <seed> <vector dir> <scenario json>
set -uo pipefail

binary=$1
test=$2
seed=$3
vectors=$4
scenario=$5
# logs and the failure list sit in the build folder of the binary
build_dir=$(dirname "$(dirname "$(dirname "${binary}")")")
log_dir=${build_dir}/tb/logs
log=${log_dir}/${test}_s${seed}.log
mkdir -p "${log_dir}"

if ! args=$(python3 dv/tb/tb_args.py "${scenario}"); then
  echo "${test} seed ${seed}: cannot read the testbench knobs of ${scenario}"
  exit 1
fi

# the error log and the aborted flags are checked again from the port trace after the run, and so are
# the drops the scoreboard let go missing as replaceable
trace=${log_dir}/${test}_s${seed}.trace
args="${args} +PORT_TRACE=${trace}"

# shellcheck disable=SC2086
"${binary}" +verilator+rand+reset+2 +verilator+seed+"${seed}" +TEST="${test}" +SEED="${seed}" \
  +VEC="${vectors}" ${args} >"${log}" 2>&1
status=$?

if ! PYTHONPATH=dv/model python3 -m dlp_model.errlog "${trace}" --scoreboard "${log}" >>"${log}" 2>&1; then
  echo "TEST FAILED ${test} seed ${seed}: the replay of the port trace differs" >>"${log}"
  status=1
fi

grep -E "^TB_INFO|^TEST " "${log}" | tail -n 40
if [ "${status}" -eq 0 ] && grep -q "^TEST PASSED" "${log}"; then
  exit 0
fi

# failing cases are collected for the report
{
  echo "${test} seed ${seed} (exit ${status}, log ${log})"
  grep -E "TB_ERROR|%Error|TEST FAILED" "${log}" | head -n 12 | sed 's/^/  /'
} | tee -a "${build_dir}/failures_tb.txt"
exit 1
