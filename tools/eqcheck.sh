#!/bin/bash
set -uo pipefail

# EQ_JOBS picks the jobs, so that a synthesis can be proved before layout.
jobs=${EQ_JOBS:-layout synthesis}
for job in $jobs; do
  case $job in
    layout | synthesis) ;;
    *) echo "error: unknown equivalence job $job"; exit 1 ;;
  esac
done
needed="EQ_WORK EQ_REFERENCE EQ_SYNTH_NETLIST EQ_STAGES EQ_TOP EQ_CLOCK EQ_LIBS EQ_WALL_S EQ_RSS_GB EQ_THREADS EQ_GOLDEN_X"
case " $jobs " in
  *" layout "*) needed="$needed EQ_ROUTED_NETLIST" ;;
esac
for name in $needed; do
  if [ -z "${!name:-}" ]; then
    echo "error: $name is not set"
    exit 1
  fi
done
files="$EQ_REFERENCE $EQ_REFERENCE.boxes $EQ_SYNTH_NETLIST ${EQ_ROUTED_NETLIST:-}"
for file in $files; do
  [ -f "$file" ] || { echo "error: $file is missing"; exit 1; }
done
[ -d "$EQ_STAGES" ] || { echo "error: stages folder $EQ_STAGES is missing"; exit 1; }

# The stages lead to the synthesized netlist, so the top is proved in two
# jobs: the synthesized netlist against the reference of the RTL, guided by
# the stages, and the routed netlist against the synthesized one.
mkdir -p "$EQ_WORK"
work=$(cd "$EQ_WORK" && pwd -P)

# $1 job folder; eqcheck refuses a path through a symbolic link and inputs in
# the folder it runs in, so each job runs in its resolved folder with the
# inputs one level below.
copy_libraries() {
  mkdir -p "$1/in/lib"
  libs=""
  for lib in $EQ_LIBS; do
    base=$(basename "$lib" .gz)
    case "$lib" in
      *.gz) gzip -dc "$lib" > "$1/in/lib/$base" ;;
      *) cp "$lib" "$1/in/lib/$base" ;;
    esac
    libs="$libs${libs:+, }'in/lib/$base'"
  done
}

# $1 job name; only exit 0 is a proof, and exit 2 (no answer) can hide a real
# fault.
run_job() {
  local folder="$work/$1"
  local start status seconds verdict
  cd "$folder" || return 1
  start=$(date +%s)
  eqcheck --config job.yaml > eqcheck.log 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [ $status -eq 0 ]; then
    grep 'Verdict' eqcheck.log | tail -n 1
    echo "equivalence check $1 passed in $seconds s"
    return 0
  fi
  tail -n 20 eqcheck.log
  case $status in
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    3) verdict="netlist refused" ;;
    4) verdict="job, library or reference refused" ;;
    *) verdict="tool could not run" ;;
  esac
  echo "error: equivalence check $1 failed: $verdict (exit $status, $seconds s)"
  return 1
}

# SYNTHESIS JOB
folder="$work/synthesis"
rm -rf "$folder"
mkdir -p "$folder/in"
cp "$EQ_REFERENCE" "$folder/in/ref.v"
cp "$EQ_REFERENCE.boxes" "$folder/in/ref.v.boxes"
cp "$EQ_SYNTH_NETLIST" "$folder/in/net.v"
cp -r "$EQ_STAGES" "$folder/in/stages"
copy_libraries "$folder"
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQ_TOP'
verilog_design2_top: '$EQ_TOP'
liberty_files: [$libs]
mode: ${EQ_MODE:-replace}
golden_x: $EQ_GOLDEN_X
coarse_cells: true
clock: ['$EQ_CLOCK']
hints: ['in/stages']
budget_wall_s: $EQ_WALL_S
budget_rss_gb: $EQ_RSS_GB
threads: $EQ_THREADS
report_json: 'report.json'
JOB

# LAYOUT JOB
case " $jobs " in
  *" layout "*)
    folder="$work/layout"
    rm -rf "$folder"
    mkdir -p "$folder/in"
    cp "$EQ_SYNTH_NETLIST" "$folder/in/synth.v"
    cp "$EQ_ROUTED_NETLIST" "$folder/in/routed.v"
    copy_libraries "$folder"
    cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$EQ_TOP'
verilog_design2_top: '$EQ_TOP'
liberty_files: [$libs]
mode: replace
golden_x: free
clock: ['$EQ_CLOCK']
budget_wall_s: $EQ_WALL_S
budget_rss_gb: $EQ_RSS_GB
threads: $EQ_THREADS
report_json: 'report.json'
JOB
    ;;
esac

# RUN
failed=0
for job in layout synthesis; do
  case " $jobs " in
    *" $job "*) run_job $job || failed=1 ;;
  esac
done
exit $failed
