#!/usr/bin/env bash
# Sequential equivalence of ane_chan_update's RTL and its synthesis netlist
# by Yosys and ABC's dsec
# usage: equiv_chan_update.sh WORK_DIR NETLIST LIBERTY..
set -euo pipefail

work=$1
netlist=$2
shift 2
libs=("$@")
budget=${EQUIV_BUDGET_S:-1800}
top=ane_chan_update
macro=fakeregfile_128x64

mkdir -p "$work"
export TMPDIR=/tmp
start=$(date +%s)

# The netlist's flip-flops must all store the complement of D, because the
# power-up state below is set by that rule
flops=$(grep -oE '^\s*DFF[A-Za-z0-9_]*' "$netlist" | sort -u | tr -d ' ')
if [ -z "$flops" ] || grep -qv '^DFFHQN' <<<"$flops"; then
  echo "equivalence: flip-flop cells other than DFFHQN in $netlist: $flops"
  exit 1
fi

cell_libs=()
macro_lib=
for lib in "${libs[@]}"; do
  case "$lib" in
    *"$macro"*) macro_lib=$lib ;;
    *fakeram*) ;;
    *) cell_libs+=("$lib") ;;
  esac
done
if [ -z "$macro_lib" ] || [ ${#cell_libs[@]} -eq 0 ]; then
  echo "equivalence: the cell libraries and the $macro library are needed"
  exit 1
fi

# Both sides end the same way. The macros become ports, so they are compared
# at their pins. Every register powers up as 0, and one reset cycle with the
# other inputs unknown (unknowns then 0) gives the start state. Synthesis
# keeps the read pointer of the delay line as the write pointer plus a
# constant, which holds only after a reset, so the proof starts there.
finish() {
  local power_up=$1
  cat <<EOF
expose -evert t:$macro
techmap
dffunmap
setundef -undriven -zero
setundef -init $power_up
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w -no-undriven-check
setundef -init $power_up
opt_clean
EOF
}

# RTL as in synthesis, assertions left out
{
  echo "read_slang -D SYNTHESIS --top $top -f rtl/ane_ofdmrx.f -f rtl/macro_models.f --blackboxed-module $macro"
  echo "hierarchy -top $top"
  echo "proc"
  echo "flatten"
  echo "memory"
  echo "opt_clean"
  finish -zero
  echo "write_blif $work/gold.blif"
} >"$work/gold.ys"

# Netlist with the cells' functions. The library's flip-flops hold the
# complement of D, so an all-ones state is the all-zero state of the RTL.
{
  for lib in "${cell_libs[@]}"; do
    echo "read_liberty -ignore_miss_func $lib"
  done
  echo "read_liberty -lib $macro_lib"
  echo "read_verilog $netlist"
  echo "hierarchy -top $top"
  echo "flatten -noscopeinfo"
  echo "opt_clean"
  finish -one
  echo "write_blif $work/gate.blif"
} >"$work/gate.ys"

yosys -q -l "$work/gold.log" "$work/gold.ys" >/dev/null
yosys -q -l "$work/gate.log" "$work/gate.ys" >/dev/null

for side in gold gate; do
  yosys-abc -c "read_blif $work/$side.blif; strash; zero; write_aiger -s $work/$side.aig" \
    >"$work/$side.abc.log" 2>&1
done

# Ports must agree by name, since dsec pairs them so
ports() {
  awk '/^\.(inputs|outputs) / { on = 1; kind = $1 }
    on { for (i = 1; i <= NF; i++) if ($i != "\\" && $i !~ /^\./) print kind, $i
         on = ($NF == "\\") }' "$1" | sort
}
ports "$work/gold.blif" >"$work/gold.ports"
ports "$work/gate.blif" >"$work/gate.ports"
if ! diff "$work/gold.ports" "$work/gate.ports" >"$work/ports.diff"; then
  echo "equivalence: the two sides have different ports ($work/ports.diff)"
  exit 1
fi
outputs=$(grep -c '^\.outputs ' "$work/gold.ports")

# ABC does not keep to its own time limit inside the first sweep, so the
# budget is enforced from outside, and line buffering keeps the log of a
# stopped run
verdict=FAIL
if timeout $((budget + 60)) stdbuf -oL yosys-abc -c "dsec -v -T $budget $work/gold.aig $work/gate.aig" \
  >"$work/dsec.log" 2>&1 && grep -q 'Networks are equivalent' "$work/dsec.log"; then
  verdict=PASS
fi
seconds=$(($(date +%s) - start))

if [ "$verdict" = PASS ]; then
  echo "PROVED from the reset state: all $outputs output bits, macro pins included, ${seconds} s"
else
  tail -n 5 "$work/dsec.log" || true
  echo "NOT PROVED after ${seconds} s (budget ${budget} s, log in $work/dsec.log)"
  exit 1
fi
