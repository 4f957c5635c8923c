#!/bin/bash
set -uo pipefail

# EQ_UNITS_JOBS picks the jobs: units, glue and flat. EQ_UNITS_ONLY, if set,
# names the units whose jobs run.
jobs=${EQ_UNITS_JOBS:-units glue flat}
for job in $jobs; do
  case $job in
    units | glue | flat) ;;
    *) echo "error: unknown equivalence job $job"; exit 1 ;;
  esac
done
needed="EQ_WORK EQ_TOP EQ_CLOCK EQ_LIBS EQ_GOLDEN_X EQ_FILE_LIST EQ_UNITS EQ_UNIT_HINTS EQ_HIER_NETLIST
  EQ_FLAT_NETLIST EQ_UNIT_WALL_S EQ_UNIT_RSS_GB EQ_UNIT_THREADS EQ_UNIT_PARALLEL EQ_WALL_S EQ_RSS_GB
  EQ_THREADS"
for name in $needed; do
  if [ -z "${!name:-}" ]; then
    echo "error: $name is not set"
    exit 1
  fi
done
for file in "$EQ_FILE_LIST" "$EQ_HIER_NETLIST" "$EQ_FLAT_NETLIST"; do
  [ -f "$file" ] || { echo "error: $file is missing"; exit 1; }
done

mkdir -p "$EQ_WORK"
work=$(cd "$EQ_WORK" && pwd -P)
summary="$work/summary.tsv"
printf 'job\tcells\tpoints\tseconds\tresult\n' > "$summary"

# EQ_UNITS holds one word a unit, its name and then the parameters that its
# parent gives it, as in bqk_ffe:LANES=14.
units=""
for word in $EQ_UNITS; do
  units="$units ${word%%:*}"
done

# UNIT NETLISTS
# Each unit is a module of the hierarchical netlist, or several where its
# places came out unlike (bqk_ffe_symbol$1), and the top is the glue around
# them. A unit inside another, such as the FFE's symbol slices, is a box in
# the proof of its parent. Another module would leave logic unchecked, so it
# stops the run.
split="$work/netlist"
rm -rf "$split"
mkdir -p "$split"
awk -v folder="$split" '
  /^module / { name = $2; sub(/\(.*/, "", name); sub(/^\\/, "", name); file = folder "/" name ".v" }
  file != "" { print > file }
  /^endmodule/ { close(file); file = "" }
' "$EQ_HIER_NETLIST"

# $1 module; prints its unit, or nothing
unit_of() {
  local unit
  for unit in $units; do
    case "$1" in
      "$unit" | "$unit\$"[0-9]* | "$unit\$v"[0-9]*) echo "$unit"; return ;;
    esac
  done
}

modules=""
for file in "$split"/*.v; do
  module=$(basename "$file" .v)
  [ "$module" = "$EQ_TOP" ] && continue
  if [ -z "$(unit_of "$module")" ]; then
    echo "error: module $module of $EQ_HIER_NETLIST is neither a unit nor the top"
    exit 1
  fi
  modules="$modules $module"
done
for unit in $units $EQ_TOP; do
  [ -f "$split/$unit.v" ] || { echo "error: $EQ_HIER_NETLIST has no module $unit"; exit 1; }
done

# $1 module file, $2 copy; the copy names each unit inside by the unit
# alone, as the boxes of the reference do, and prints those units.
box_units() {
  local type unit boxes=""
  cp "$1" "$2"
  for type in $(grep -E '^ +[^ ]+ +[^ ]+ *\($' "$1" | awk '{ sub(/^\\/, "", $1); print $1 }' | sort -u); do
    unit=$(unit_of "$type")
    [ -n "$unit" ] || continue
    if [ "$type" != "$unit" ]; then
      awk -v type="$type" -v unit="$unit" '
        { word = $1; sub(/^\\/, "", word) }
        word == type && /\($/ { sub(/^ +[^ ]+/, "  " unit) }
        { print }
      ' "$2" > "$2.tmp" && mv "$2.tmp" "$2"
    fi
    case " $boxes " in
      *" $unit "*) ;;
      *) boxes="$boxes $unit" ;;
    esac
  done
  echo $boxes
}

# $1 job folder; the libraries are copied into it as a list for the job file.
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

# $1 job name, $2 cell count; only exit 0 is a proof, and exit 2 (no
# answer) can hide a real fault. The points are those of the candidate,
# outputs and register inputs.
run_job() {
  local folder="$work/$1"
  local start status seconds verdict points
  start=$(date +%s)
  (cd "$folder" && eqcheck --config job.yaml > eqcheck.log 2>&1)
  status=$?
  seconds=$(( $(date +%s) - start ))
  points=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["designs"][1]["compare_points"]["collected"])' \
    "$folder/report.json" 2> /dev/null)
  case $status in
    0) verdict="equivalent" ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    3) verdict="netlist refused" ;;
    4) verdict="job, library or reference refused" ;;
    *) verdict="tool could not run" ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$1" "$2" "${points:--}" "$seconds" "$verdict" > "$folder/result.tsv"
  if [ $status -eq 0 ]; then
    echo "equivalence check $1 passed in $seconds s"
    return 0
  fi
  grep 'Verdict' "$folder/eqcheck.log" | tail -n 1 | cut -c1-400
  echo "error: equivalence check $1 failed: $verdict (exit $status, $seconds s)"
  return 1
}

# $1 netlist; instances of units are not counted as cells.
cell_count() {
  awk -v units=" $units " '
    /^ +[^ ]+ +[^ ]+ *\($/ {
      type = $1
      sub(/^\\/, "", type)
      sub(/\$v?[0-9]+$/, "", type)
      if (index(units, " " type " ") == 0) count++
    }
    END { print count + 0 }
  ' "$1"
}

# $1 unit or the top; prints the parameters that EQ_UNITS or EQ_PARAMETERS
# give it, as -G options
unit_options() {
  local word parameters assignment
  if [ "$1" = "$EQ_TOP" ]; then
    for assignment in ${EQ_PARAMETERS:-}; do
      printf -- '-G %s ' "$assignment"
    done
    return
  fi
  for word in $EQ_UNITS; do
    [ "${word%%:*}" = "$1" ] || continue
    parameters=${word#*:}
    [ "$parameters" = "$word" ] && parameters=""
    for assignment in ${parameters//,/ }; do
      printf -- '-G %s ' "$assignment"
    done
  done
}

# $1 top, $2 folder, $3 units that are boxes; writes the reference
write_reference() {
  local options unit
  options=$(unit_options "$1")
  for unit in $3; do
    options="$options --blackbox $unit"
  done
  if ! gatesyn ref --top "$1" $options --findings "$2/in/ref.findings" \
      -o "$2/in/ref.v" -f "$EQ_FILE_LIST" > "$2/ref.log" 2>&1; then
    tail -n 5 "$2/ref.log"
    echo "error: no reference of $1"
    return 1
  fi
}

# UNIT JOBS
# Each module of a unit is proved against the reference of the unit's text
# with the parameters that its parent gives it. The stages of a synthesis of
# the unit alone, with the same settings, serve as hints.
prepare_unit() {
  local module=$1 unit folder boxes
  unit=$(unit_of "$module")
  folder="$work/units/${module//\$/.}"
  rm -rf "$folder"
  mkdir -p "$folder/in"
  boxes=$(box_units "$split/$module.v" "$folder/in/net.v")
  awk -v unit="$unit" '/^module / && !named { sub(/^module [^ (]+ */, "module " unit); named = 1 } { print }' \
    "$folder/in/net.v" > "$folder/in/net.tmp" && mv "$folder/in/net.tmp" "$folder/in/net.v"
  write_reference "$unit" "$folder" "$boxes" || return 1
  hints=""
  if [ -d "$EQ_UNIT_HINTS/$unit/stages" ]; then
    cp -r "$EQ_UNIT_HINTS/$unit/stages" "$folder/in/stages"
    hints="hints: ['in/stages']"
  fi
  copy_libraries "$folder"
  cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: $EQ_GOLDEN_X
coarse_cells: true
clock: ['$EQ_CLOCK']
$hints
budget_wall_s: $EQ_UNIT_WALL_S
budget_rss_gb: $EQ_UNIT_RSS_GB
threads: $EQ_UNIT_THREADS
report_json: 'report.json'
JOB
}

failed=""
case " $jobs " in
  *" units "*)
    running=0
    for module in $modules; do
      job="units/${module//\$/.}"
      case " ${EQ_UNITS_ONLY:-$units} " in
        *" $(unit_of "$module") "*) ;;
        *) continue ;;
      esac
      if ! prepare_unit "$module"; then
        failed="$failed $job"
        continue
      fi
      if [ $running -ge "$EQ_UNIT_PARALLEL" ]; then
        wait -n
        running=$(( running - 1 ))
      fi
      ( run_job "$job" "$(cell_count "$split/$module.v")" > "$work/$job/run.log" 2>&1
        cat "$work/$job/run.log" ) &
      running=$(( running + 1 ))
    done
    wait
    for module in $modules; do
      job="units/${module//\$/.}"
      case " ${EQ_UNITS_ONLY:-$units} " in
        *" $(unit_of "$module") "*) ;;
        *) continue ;;
      esac
      result="$work/$job/result.tsv"
      if [ -f "$result" ]; then
        cat "$result" >> "$summary"
        awk -F '\t' '$5 != "equivalent" { exit 1 }' "$result" || failed="$failed $job"
      else
        case " $failed " in
          *" $job "*) ;;
          *) failed="$failed $job" ;;
        esac
      fi
    done
    ;;
esac

# GLUE JOB
# The top of the hierarchical netlist, with the units as boxes, against the
# reference of the top with the same boxes.
case " $jobs " in
  *" glue "*)
    folder="$work/glue"
    rm -rf "$folder"
    mkdir -p "$folder/in"
    boxes=$(box_units "$split/$EQ_TOP.v" "$folder/in/net.v")
    if write_reference "$EQ_TOP" "$folder" "$boxes"; then
      copy_libraries "$folder"
      cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQ_TOP'
verilog_design2_top: '$EQ_TOP'
liberty_files: [$libs]
mode: replace
golden_x: $EQ_GOLDEN_X
coarse_cells: true
clock: ['$EQ_CLOCK']
budget_wall_s: $EQ_UNIT_WALL_S
budget_rss_gb: $EQ_UNIT_RSS_GB
threads: $EQ_UNIT_THREADS
report_json: 'report.json'
JOB
      run_job glue "$(cell_count "$split/$EQ_TOP.v")" || failed="$failed glue"
      cat "$folder/result.tsv" >> "$summary"
    else
      failed="$failed glue"
    fi
    ;;
esac

# FLAT JOB
# The flat netlist that was laid out against the hierarchical one. The
# kept units were built where they stand, with the times of the whole top,
# so the two netlists are alike and the job takes no hints. eqcheck refuses
# two ladders in one job, and one ladder leads from the text, not from
# either netlist.
case " $jobs " in
  *" flat "*)
    folder="$work/flat"
    rm -rf "$folder"
    mkdir -p "$folder/in"
    cp "$EQ_HIER_NETLIST" "$folder/in/hier.v"
    cp "$EQ_FLAT_NETLIST" "$folder/in/flat.v"
    copy_libraries "$folder"
    cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/hier.v']
  - ['in/flat.v']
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
    run_job flat "$(cell_count "$EQ_FLAT_NETLIST")" || failed="$failed flat"
    cat "$folder/result.tsv" >> "$summary"
    ;;
esac

# SUMMARY
echo
column -t -s $'\t' "$summary"
if [ -n "$failed" ]; then
  echo "error: not proved:$failed"
  exit 1
fi
echo "equivalence by units passed: $jobs"
