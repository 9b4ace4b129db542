#!/usr/bin/env bash
# Equivalence of two versions of ane_fine_timing by Yosys's equiv passes
# usage: equiv_fine_timing.sh WORK_DIR GOLD_DIR GATE_DIR
set -euo pipefail

work=$1
gold_dir=$2
gate_dir=$3
budget=${EQUIV_BUDGET_S:-1200}

lib=(rtl/pkg/ane_pkg.sv rtl/common/ane_cordic_pkg.sv rtl/common/ane_delay.sv
  rtl/common/ane_cmul.sv rtl/common/ane_cordic_vec.sv rtl/sync/ane_ltf_ref_rom.sv
  rtl/sync/ane_ltf_ref.sv rtl/sync/ane_ltf_corr.sv)
shared=(ane_ltf_ref ane_ltf_corr ane_cordic_vec ane_cmul ane_delay)
split=(ane_fine_metric ane_fine_energy ane_fine_cfo)

mkdir -p "$work"
export TMPDIR=/tmp

# The shared blocks are the same files on both sides, so we keep them as black
# boxes and let equiv_struct pair their instances, which it does only when the
# two instances have the same parameters and proven-equal inputs.
read_opts="-D SYNTHESIS"
for module in "${shared[@]}"; do
  read_opts+=" --blackboxed-module $module"
done

read_design() {
  local side=$1
  shift
  yosys -q -l "$work/read_$side.log" -p "
    read_slang $read_opts --top ane_fine_timing ${lib[*]} $*
    proc
    opt_clean
    memory
    opt_clean
    write_rtlil $work/$side.il
    tee -q -o $work/$side.wires select -list w:*
    tee -q -o $work/$side.regs select -list t:\$dff %co:+[Q] w:* %i"
  sed -i 's|^ane_fine_timing/||' "$work/$side.wires" "$work/$side.regs"
}

gate_files=()
for module in "${split[@]}" ane_fine_timing; do
  if [ -f "$gate_dir/$module.sv" ]; then
    gate_files+=("$gate_dir/$module.sv")
  fi
done

start=$(date +%s)
read_design gold "$gold_dir/ane_fine_timing.sv"
read_design gate "${gate_files[@]}"

# Names from the split modules
# Flattening prefixes the instance name. We strip it where the bare name is
# free, and leave ports alone because their top-level nets already carry the
# same signals under the former names. The gate's corr is packed with the
# first hypothesis in the low bits, the former unpacked array has it in the
# high bits, so the name must not be paired.
{
  echo "cd ane_fine_timing"
  grep -E '^u_(metric|energy|cfo)\.' "$work/gate.wires" | while read -r name; do
    bare=${name#u_*.}
    case "$bare" in
      i_* | o_* | corr) continue ;;
    esac
    if ! grep -qxF "$bare" "$work/gate.wires"; then
      echo "rename $name $bare"
    fi
  done
  echo "cd .."
} >"$work/rename.ys"
printf 'metric_r\ncorr\n' >"$work/blacklist.txt"

# Output bits that must each end in a proven $equiv cell
out_bits=$(awk '$1 == "module" { top = ($2 == "\\ane_fine_timing") }
  top && $1 == "wire" && / output / { total += ($2 == "width") ? $3 : 1 }
  END { print total }' "$work/gold.il")

# The metric pair is 2 x 23 bits, packed in the split and unpacked in the
# former module, so its two halves are paired crosswise by hand.
cat >"$work/equiv.ys" <<EOF
read_rtlil $work/gold.il
rename ane_fine_timing gold
design -stash gold_design
read_rtlil $work/gate.il
script $work/rename.ys
rename ane_fine_timing gate
design -copy-from gold_design gold
equiv_make -blacklist $work/blacklist.txt gold gate equiv
cd equiv
equiv_add metric_r_gold[45:23] metric_r_gate[22:0]
equiv_add metric_r_gold[22:0] metric_r_gate[45:23]
tee -q -o $work/out_count.txt select -count w:o_*_gate %co t:\$equiv %i
cd ..
equiv_struct equiv
equiv_simple -seq 2 equiv
equiv_induct -ignore-unknown-cells -seq 2 equiv
cd equiv
tee -q -o $work/equiv_count.txt select -count t:\$equiv
cd ..
equiv_status -assert equiv
EOF

verdict=FAIL
if timeout "$budget" yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1; then
  verdict=PASS
fi
seconds=$(($(date +%s) - start))

equivs=$(grep -o '[0-9]\+' "$work/equiv_count.txt" 2>/dev/null | tail -n 1 || true)
outputs=$(grep -o '[0-9]\+' "$work/out_count.txt" 2>/dev/null | tail -n 1 || true)
gold_regs=$(wc -l <"$work/gold.regs")
gate_regs=$(wc -l <"$work/gate.regs")
merged=$(grep -c 'using strategy gold-gate-pairs' "$work/equiv.log" || true)

if [ "$verdict" = PASS ] && [ "${outputs:-0}" != "$out_bits" ]; then
  echo "equivalence: only ${outputs:-0} of $out_bits output bits were compared"
  verdict=FAIL
fi

if [ "$verdict" = PASS ]; then
  echo "PROVED unbounded: ${equivs} equivalence points, all ${out_bits} output bits," \
    "${gold_regs}/${gate_regs} registers, ${merged} shared-block instance pairs, ${seconds} s"
else
  grep -m 20 'Unproven \$equiv' "$work/equiv.log" || true
  echo "NOT PROVED after ${seconds} s (budget ${budget} s, log in $work/equiv.log)"
  exit 1
fi
