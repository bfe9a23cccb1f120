#!/usr/bin/env bash
# prove one unit's routed netlist equal to its RTL reference
# usage: tools/eqcheck.sh UNIT (after make pnr and the reference of tools.mk's EQ_REF)
set -euo pipefail
unit=$1
base=build/pnr/$unit
result=$base/results/asap7/enna_ec_$unit/base
final=$result/6_final.v
synth=$result/1_2_yosys.v
work=$base/eq
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# a unit of EQ_STEPS goes in two jobs, through the netlist that synthesis handed to the layout
steps=0
case " ${EQ_STEPS:-} " in *" $unit "*) steps=1 ;; esac

test -s "$final" || { echo "eqcheck $unit: no routed netlist $final" >&2; exit 1; }
test -s "$work/ref/ref.v" || { echo "eqcheck $unit: no reference $work/ref/ref.v" >&2; exit 1; }
if [ "$steps" -eq 1 ]; then
  test -s "$synth" || { echo "eqcheck $unit: no synthesized netlist $synth" >&2; exit 1; }
fi

# inputs one folder below the working folder, with no symbolic links on the way
mkdir -p "$work/net" "$work/lib"
work=$(realpath "$work")
rm -rf "$work/st" "$work/pair"
if [ "$steps" -eq 1 ]; then
  cp "$synth" "$work/net/net.v"
else
  cp "$final" "$work/net/net.v"
fi
cp -r "$base/stages" "$work/st"
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  if [ -f "$lib_dir/asap7sc7p5t_$name.lib.gz" ]; then
    gzip -dc "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$work/lib/$name.lib"
  else
    cp "$lib_dir/asap7sc7p5t_$name.lib" "$work/lib/$name.lib"
  fi
  libs="$libs'lib/$name.lib', "
done
for name in fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64; do
  cp "$lib_dir/$name.lib" "$work/lib/$name.lib"
  libs="$libs'lib/$name.lib', "
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['net/net.v', 'ref/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['st']
report_json: 'report.json'
budget_wall_s: ${EQ_WALL:-1800}
threads: ${EQ_THREADS:-2}
JOB

# synthesized against routed, with every register paired to its own
if [ "$steps" -eq 1 ]; then
  mkdir -p "$work/pair/syn" "$work/pair/net"
  cp "$synth" "$work/pair/syn/syn.v"
  cp "$final" "$work/pair/net/net.v"
  cp -r "$work/lib" "$work/pair/lib"
  cat > "$work/pair/job.yaml" <<JOB
input_paths:
  - ['syn/syn.v']
  - ['net/net.v']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${libs%, }]
registers: paired
clock: ['clk']
report_json: 'report.json'
budget_wall_s: ${EQ_WALL:-1800}
threads: ${EQ_THREADS:-2}
JOB
fi

run_job() {
  local status=0
  (cd "$1" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
  tail -n 5 "$1/eqcheck.log"
  if [ "$status" -ne 0 ]; then
    echo "eqcheck $unit: $2 exit $status, not a proof" >&2
    exit 1
  fi
}

if [ "$steps" -eq 1 ]; then
  run_job "$work" "RTL against synthesized netlist"
  run_job "$work/pair" "synthesized against routed netlist"
else
  run_job "$work" "RTL against routed netlist"
fi
echo "eqcheck $unit: equivalent"
