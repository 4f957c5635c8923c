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
[ -n "${EQ_UNITS_BY_PLACE:-}" ] && needed="$needed EQ_UNIT_SYNTH SYNTH_SDC"
for name in $needed; do
  if [ -z "${!name:-}" ]; then
    echo "error: $name is not set"
    exit 1
  fi
done
inputs="$EQ_FILE_LIST $EQ_HIER_NETLIST"
case " $jobs " in
  *" flat "*) inputs="$inputs $EQ_FLAT_NETLIST" ;;
esac
for file in $inputs; do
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
by_place=${EQ_UNITS_BY_PLACE:-}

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

# $1 module; prints its unit, or nothing. A unit with several sets of
# parameters has a module for each, named by a hash (bqk_fft__05b2f7ff).
unit_of() {
  local unit
  for unit in $units; do
    case "$1" in
      "$unit" | "$unit\$"[0-9]* | "$unit\$v"[0-9]* | "${unit}__"[0-9a-f]*) echo "$unit"; return ;;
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
[ -f "$split/$EQ_TOP.v" ] || { echo "error: $EQ_HIER_NETLIST has no module $EQ_TOP"; exit 1; }
for unit in $units; do
  found=0
  for module in $modules; do
    [ "$(unit_of "$module")" = "$unit" ] && found=1 && break
  done
  [ $found -eq 1 ] || { echo "error: $EQ_HIER_NETLIST has no module of $unit"; exit 1; }
done

# $1 module file, $2 copy; the copy names each unit inside by the unit
# alone, as the boxes of the reference do, and prints those units. Units by
# place are named once the reference is written.
box_units() {
  local type unit boxes=""
  cp "$1" "$2"
  for type in $(grep -E '^ +[^ ]+ +[^ ]+ *\($' "$1" | awk '{ sub(/^\\/, "", $1); print $1 }' | sort -u); do
    unit=$(unit_of "$type")
    [ -n "$unit" ] || continue
    case " $by_place " in
      *" $unit "*) ;;
      *)
        if [ "$type" != "$unit" ]; then
          awk -v type="$type" -v unit="$unit" '
            { word = $1; sub(/^\\/, "", word) }
            word == type && /\($/ { sub(/^ +[^ ]+/, "  " unit) }
            { print }
          ' "$2" > "$2.tmp" && mv "$2.tmp" "$2"
        fi
        ;;
    esac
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
      sub(/__[0-9a-f]+$/, "", type)
      if (index(units, " " type " ") == 0) count++
    }
    END { print count + 0 }
  ' "$1"
}

# $1 module or the top; prints the parameters that EQ_UNITS, the table of
# a unit by place or EQ_PARAMETERS give it, as -G options
unit_options() {
  local word parameters assignment unit
  if [ "$1" = "$EQ_TOP" ]; then
    for assignment in ${EQ_PARAMETERS:-}; do
      printf -- '-G %s ' "$assignment"
    done
    return
  fi
  unit=$(unit_of "$1")
  case " $by_place " in
    *" $unit "*)
      parameters=$(place_parameters "$1") || return 1
      for assignment in $parameters; do
        printf -- '-G %s ' "$assignment"
      done
      return
      ;;
  esac
  for word in $EQ_UNITS; do
    [ "${word%%:*}" = "$unit" ] || continue
    parameters=${word#*:}
    [ "$parameters" = "$word" ] && parameters=""
    for assignment in ${parameters//,/ }; do
      printf -- '-G %s ' "$assignment"
    done
  done
}

# $1 top, $2 folder, $3 units that are boxes, $4 module whose parameters
# apply if not the top's; writes the reference. The instances of units by
# place in the netlist then take the names of their boxes.
write_reference() {
  local options unit type box
  options=$(unit_options "${4:-$1}") || { echo "error: no parameters for ${4:-$1}"; return 1; }
  for unit in $3; do
    options="$options --blackbox $unit"
  done
  if ! gatesyn ref --top "$1" $options --findings "$2/in/ref.findings" \
      -o "$2/in/ref.v" -f "$EQ_FILE_LIST" > "$2/ref.log" 2>&1; then
    tail -n 5 "$2/ref.log"
    echo "error: no reference of $1"
    return 1
  fi
  for type in $(grep -E '^ +[^ ]+ +[^ ]+ *\($' "$2/in/net.v" | awk '{ sub(/^\\/, "", $1); print $1 }' | sort -u); do
    unit=$(unit_of "$type")
    [ -n "$unit" ] || continue
    case " $by_place " in
      *" $unit "*) ;;
      *) continue ;;
    esac
    if ! box=$(box_of "$type" "$2/in/ref.v.boxes"); then
      echo "error: $type has the ports of no single box of the reference of $1"
      return 1
    fi
    awk -v type="$type" -v box="$box" '
      { word = $1; sub(/^\\/, "", word) }
      word == type && /\($/ { sub(/^ +[^ ]+/, "  " box) }
      { print }
    ' "$2/in/net.v" > "$2/in/net.tmp" && mv "$2/in/net.tmp" "$2/in/net.v"
  done
}

# UNITS BY PLACE
# A unit by place takes the parameters of its place. A reference of the top
# with the unit as a box lists each set of values under its box name, and a
# module of the netlist belongs to the box with its ports, because synthesis
# names the sets by another hash. Each set is synthesized alone with the
# settings of the layout build, for the hints of its proof.
tables="$work/parameters"
rm -rf "$tables"
mkdir -p "$tables"
for unit in $by_place; do
  options=$(unit_options "$EQ_TOP")
  if ! gatesyn ref --top "$EQ_TOP" $options --boxes-by-parameters --blackbox "$unit" \
      -o "$tables/$unit.v" -f "$EQ_FILE_LIST" > "$tables/$unit.log" 2>&1; then
    tail -n 5 "$tables/$unit.log"
    echo "error: no reference of $EQ_TOP with $unit as a box"
    exit 1
  fi
  if ! python3 - "$tables/$unit.v.boxes" "$unit" > "$tables/$unit.tsv" <<'PARSE'
import re, sys
found = 0
for line in open(sys.argv[1]):
    match = re.match(r"// (\S+): (\S+) #\((.*)\)\s*$", line)
    if not match or match.group(2) != sys.argv[2]:
        continue
    values = []
    for name, width, base, digits in re.findall(r"\.(\w+)\((\d+)'([hbdo])([0-9a-fA-F_]+)\)", match.group(3)):
        values.append("%s=%d" % (name, int(digits.replace("_", ""), {"h": 16, "b": 2, "d": 10, "o": 8}[base])))
    print(match.group(1) + "\t" + " ".join(values))
    found += 1
sys.exit(0 if found else 1)
PARSE
  then
    echo "error: no parameters of $unit in $tables/$unit.v.boxes"
    exit 1
  fi
done

# $1 module, $2 file of boxes; prints the box of the module's unit that has
# exactly the module's ports, and fails unless there is one
box_of() {
  python3 - "$split/$1.v" "$2" "$(unit_of "$1")" <<'MATCH'
import re, sys
port = re.compile(r"^\s*(input|output|inout)\s*(\[\d+:\d+\])?\s*([^\s;]+)\s*;")
def ports(lines):
    return sorted(m.groups("") for m in map(port.match, lines) if m)
module = ports(open(sys.argv[1]))
boxes, name = {}, None
for line in open(sys.argv[2]):
    m = re.match(r"^module\s+([^\s(]+)", line)
    if m:
        name = m.group(1)
        boxes[name] = []
    elif line.startswith("endmodule"):
        name = None
    elif name:
        boxes[name].append(line)
unit = sys.argv[3]
found = [box for box, lines in boxes.items()
         if (box == unit or box.startswith(unit + "__")) and ports(lines) == module]
if len(found) != 1:
    sys.exit(1)
print(found[0])
MATCH
}

# $1 module of a unit by place; prints the box name of its set of values
place_box() {
  box_of "$1" "$tables/$(unit_of "$1").v.boxes"
}

# $1 module of a unit by place; prints its parameters
place_parameters() {
  local box
  box=$(place_box "$1") || return 1
  awk -F '\t' -v name="$box" '$1 == name { print $2; found = 1 } END { exit !found }' \
    "$tables/$(unit_of "$1").tsv"
}

case " $jobs " in
  *" units "*) by_place_modules=$modules ;;
  *) by_place_modules="" ;;
esac
for module in $by_place_modules; do
  unit=$(unit_of "$module")
  case " $by_place " in
    *" $unit "*) ;;
    *) continue ;;
  esac
  case " ${EQ_UNITS_ONLY:-$units} " in
    *" $unit "*) ;;
    *) continue ;;
  esac
  if ! box=$(place_box "$module") || ! parameters=$(place_parameters "$module"); then
    echo "error: module $module has the ports of no single box in $tables/$unit.v.boxes"
    exit 1
  fi
  folder="$EQ_UNIT_HINTS/$box"
  if [ -f "$folder/$unit.v" ] && [ "$(cat "$folder/parameters" 2> /dev/null)" = "$parameters" ]; then
    fresh=1
    for source in $(grep -v -e '^[[:space:]]*//' -e '^[[:space:]]*$' "$EQ_FILE_LIST") "$EQ_FILE_LIST" \
        "$SYNTH_SDC"; do
      [ "$folder/$unit.v" -nt "$source" ] || fresh=0
    done
    [ $fresh -eq 1 ] && continue
  fi
  rm -rf "$folder"
  mkdir -p "$folder"
  echo "$parameters" > "$folder/parameters"
  echo "synthesis of $unit alone with $parameters"
  if ! SYNTH_TOP=$unit SYNTH_OUT=$folder SYNTH_PARAMETERS="$parameters" SYNTH_STAGES=$folder/stages \
      SYNTH_THREADS=$EQ_UNIT_THREADS $EQ_UNIT_SYNTH > "$folder/synth.log" 2>&1; then
    tail -n 20 "$folder/synth.log"
    rm -f "$folder/$unit.v"
    echo "error: synthesis of $unit alone failed"
    exit 1
  fi
done

# UNIT JOBS
# Each module of a unit is proved against the reference of the unit's text
# with the parameters that its parent gives it. The stages of a synthesis of
# the unit alone, with the same settings, serve as hints.
prepare_unit() {
  local module=$1 unit folder boxes clock
  unit=$(unit_of "$module")
  folder="$work/units/${module//\$/.}"
  rm -rf "$folder"
  mkdir -p "$folder/in"
  boxes=$(box_units "$split/$module.v" "$folder/in/net.v")
  awk -v unit="$unit" '/^module / && !named { sub(/^module [^ (]+ */, "module " unit); named = 1 } { print }' \
    "$folder/in/net.v" > "$folder/in/net.tmp" && mv "$folder/in/net.tmp" "$folder/in/net.v"
  write_reference "$unit" "$folder" "$boxes" "$module" || return 1
  hints=""
  case " $by_place " in
    *" $unit "*) stages="$EQ_UNIT_HINTS/$(place_box "$module")/stages" ;;
    *) stages="$EQ_UNIT_HINTS/$unit/stages" ;;
  esac
  if [ -d "$stages" ]; then
    cp -r "$stages" "$folder/in/stages"
    hints="hints: ['in/stages']"
  fi
  copy_libraries "$folder"
  # The LMS products have no clock, and eqcheck refuses a job that names a
  # clock its top does not have (golden-lacks-named-port).
  clock="clock: ['$EQ_CLOCK']"
  grep -qw -- "$EQ_CLOCK" "$folder/in/net.v" || clock=""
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
$clock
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
