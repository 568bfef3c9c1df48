#!/usr/bin/env bash
# Run one unit testbench.
#   dv/unit/run_unit.sh UNIT [SEED] [-- SIMULATOR COMMAND...]
# Without a command the bench is built and run with Verilator. A given command is run in the
# unit's build folder, which holds files.f (sources), items.txt and bins.hex (vectors).
# UNIT_GEN_ARGS passes extra options to the vector script (rootgen: --all for every root).
# UNIT_ASSERT_LINE is an extended regular expression for the simulator's failed-assertion line.
set -euo pipefail

unit=${1:?unit name: rootgen, fft_core, ifft2, decim, ul_ref, ul_chest, ul_mmse, ul_eq, ul_rd, ul_wr or ul_ctl}
shift
seed=1
if [[ $# -gt 0 && $1 != -- ]]; then
  seed=$1
  shift
fi
command=()
if [[ $# -gt 0 && $1 == -- ]]; then
  shift
  command=("$@")
fi

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
bench=$repo/dv/unit/$unit
top=ykp_${unit}_tb
if [[ ! -d $bench ]]; then
  echo "no testbench for unit $unit" >&2
  exit 2
fi
label=verilator
[[ ${#command[@]} -gt 0 ]] && label=sim
out=${UNIT_OUT:-$repo/build/unit}/$unit-$label-$seed
rm -rf "$out"
mkdir -p "$out"

# vectors and expected values, for a bench that reads them
if [[ -f $bench/gen_$unit.py ]]; then
  # shellcheck disable=SC2086
  python3 "$bench/gen_$unit.py" "$out" --seed "$seed" ${UNIT_GEN_ARGS:-}
fi

# sources: package, the unit's modules by name, their bound checkers, the bench
sources=("$repo"/rtl/ykp_pkg.sv)
while read -r name; do
  [[ -z $name || $name == \#* ]] && continue
  for file in "$repo"/rtl/$name; do
    [[ -e $file ]] || { echo "missing source $name" >&2; exit 2; }
    sources+=("$file")
  done
done <"$bench/sources.txt"
for file in "$repo"/rtl/chk/*_chk.sv; do
  [[ -e $file ]] || continue
  base=$(basename "$file" _chk.sv)
  if grep -qx "$base.sv" "$bench/sources.txt"; then
    sources+=("$file")
  fi
done
sources+=("$bench/$top.sv")
printf '%s\n' "${sources[@]}" >"$out/files.f"

cd "$out"
if [[ ${#command[@]} -gt 0 ]]; then
  "${command[@]}" 2>&1 | tee sim.log
else
  verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -f files.f --Mdir obj >build.log 2>&1 || { cat build.log; exit 1; }
  "./obj/V$top" +items=items.txt +bins=bins.hex +verilator+seed+"$seed" +verilator+error+limit+100000 2>&1 |
    tee sim.log
fi

# the closing line decides, and no assertion may have failed
# Verilator goes on past a failed assertion under +verilator+error+limit and exits 0, so read the log.
assert_line='Assertion failed'
[[ -n ${UNIT_ASSERT_LINE:-} ]] && assert_line+="|$UNIT_ASSERT_LINE"
if grep -Eq "$assert_line" sim.log; then
  echo "failed assertions:" >&2
  grep -E "$assert_line" sim.log | sort | uniq -c | head -20 >&2
  exit 1
fi
grep -Eq '^[0-9]+ passed, 0 failed$' sim.log
