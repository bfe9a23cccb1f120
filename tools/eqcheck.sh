#!/usr/bin/env bash
# prove one unit's routed netlist equal to its RTL reference
# usage: tools/eqcheck.sh UNIT (after make pnr and the reference of tools.mk's EQ_REF)
set -euo pipefail
unit=$1
base=build/pnr/$unit
final=$base/results/asap7/enna_ec_$unit/base/6_final.v
work=$base/eq
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

test -s "$final" || { echo "eqcheck $unit: no routed netlist $final" >&2; exit 1; }
test -s "$work/ref/ref.v" || { echo "eqcheck $unit: no reference $work/ref/ref.v" >&2; exit 1; }

# inputs one folder below the working folder, with no symbolic links on the way
mkdir -p "$work/net" "$work/lib"
work=$(realpath "$work")
cp "$final" "$work/net/net.v"
rm -rf "$work/st"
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

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
tail -n 5 eqcheck.log
if [ "$status" -ne 0 ]; then
  echo "eqcheck $unit: exit $status, not a proof" >&2
  exit 1
fi
echo "eqcheck $unit: equivalent"
