#!/usr/bin/env bash
# Usage: dv/gate/run_gate.sh build-folder "steps" netlist|unit=netlist,netlist...
set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
export WAC_ROOT="$root"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
steps="$2"
shift 2
[ $# -gt 0 ] || { echo "FAIL gate: no netlist given"; exit 1; }
test_name=smoke_single_track
timeout_s="${GATE_TIMEOUT:-7200}"
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"
jobs="${JOBS:-$(nproc)}"
passed=0
failed=0

# Every tool and run stays under this much memory, so that a netlist too
# large for the machine ends in a FAIL instead of starving other jobs.
ulimit -v $(( ${GATE_MEMORY_GB:-8} * 1024 * 1024 ))

pass() { echo "PASS $1 $label"; passed=$((passed + 1)); }
fail() { echo "FAIL $1 $label: $2"; failed=$((failed + 1)); }

# Runs a command with a time limit and prints its wall time and peak memory.
measure() {
  local step="$1" what="$2" log="$3"
  shift 3
  /usr/bin/time -f "%e %M" -o "$log.time" timeout "$timeout_s" "$@" > "$log" 2>&1
  local status=$?
  read -r seconds kbytes 2> /dev/null < <(tail -n 1 "$log.time") || { seconds="?"; kbytes=0; }
  echo "INFO $step $label: $what $seconds s, peak $((kbytes / 1024)) MB"
  return $status
}

# The inputs both steps need.
missing() {
  local tool file
  for file in "${netlists[@]}"; do
    [ -f "$file" ] || { echo "netlist '$file' not found"; return; }
  done
  [ -n "$top" ] || { echo "no module in '$netlist'"; return; }
  [ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set"; return; }
  compgen -G "$cells/*RVT*.v" > /dev/null || { echo "no ASAP7 cell models in $cells"; return; }
  [ -f "$cells/empty.v" ] || { echo "$cells/empty.v not found"; return; }
  [ -x /usr/bin/time ] || { echo "/usr/bin/time not found"; return; }
  for tool in "$@"; do
    command -v "$tool" > /dev/null || { echo "$tool not found"; return; }
  done
}

# The edge formers differ in their Source and Disk parameters, which a
# netlist fixes. The six netlists are renamed after their parameters, with the
# submodules they hold, and dv/gate/wac_gate_edge_former.sv picks one.
gate_files() {
  local dir="$1" side file
  files=("$netlist")
  [ -n "$netlist" ] || { part_files "$dir"; return; }
  [ "$top" = wac_edge_former ] || return 0
  files=("$root/dv/gate/wac_gate_edge_former.sv")
  for side in home left right disk_home disk_left disk_right; do
    case "$side" in
      home) file="$netlist" ;;
      left) file="${GATE_EDGE_LEFT:-}" ;;
      right) file="${GATE_EDGE_RIGHT:-}" ;;
      disk_home) file="${GATE_EDGE_DISK_HOME:-}" ;;
      disk_left) file="${GATE_EDGE_DISK_LEFT:-}" ;;
      disk_right) file="${GATE_EDGE_DISK_RIGHT:-}" ;;
    esac
    [ -f "$file" ] || { problem="no netlist of the ${side/_/ } edge former ('$file')"; return 1; }
    sed -E "s/\<wac_edge_former\>/wac_edge_former_$side/g" "$file" > "$dir/wac_edge_former_$side.v"
    files+=("$dir/wac_edge_former_$side.v")
  done
}

# A unit given as unit=netlist,... keeps its own RTL in gate_top, and its
# sub-modules are the wrappers dv/gate/wac_gate_<module>.sv, which pick a part
# netlist by their parameters. Each part is renamed after its flow folder with
# the submodules it holds (wac_hit_copy in flow_wac_hit_copy_NumReads_4 becomes
# wac_hit_copy_NumReads_4). A netlist of make synth-unit without parameters
# or of make synth-shell keeps its name and replaces that module's RTL, so
# that the whole design can be given as its units, parts and shells.
part_files() {
  local dir="$1" file module name shells=()
  files=()
  replaced=()
  for file in "${netlists[@]}"; do
    module="$(basename "$(dirname "$(dirname "$file")")")"
    name="$(echo "$file" | sed -nE 's|.*/flow_(\w+)/results/.*|\1|p')"
    [ -n "$name" ] || { problem="'$file' is not in a flow folder of make synth-unit"; return 1; }
    if [ "$name" = "$module" ] || [ "$name" = "${module}_shell" ]; then
      files+=("$file")
      [ "$name" = "$module" ] || shells+=("$file")
      replaced+=("$module")
      continue
    fi
    sed -E "s/\<$module\>/$name/g" "$file" > "$dir/$name.v"
    files+=("$dir/$name.v")
    [[ " ${replaced[*]} " == *" $module "* ]] && continue
    [ -f "$root/dv/gate/wac_gate_${module#wac_}.sv" ] ||
      { problem="no wrapper dv/gate/wac_gate_${module#wac_}.sv"; return 1; }
    files+=("$root/dv/gate/wac_gate_${module#wac_}.sv")
    replaced+=("$module")
  done
  for file in "${shells[@]}"; do
    declared_parameters "$file" "$dir/$(basename "$(dirname "$(dirname "$file")")")_shell.v"
  done
}

# The flow writes every parameter of a black box, its localparams included,
# and Verilator and Icarus stop on an override that the module does not
# declare. A shell is therefore read with the declared parameters alone,
# taken from the wrapper or netlist that defines the module, or else its RTL.
declared_parameters() {
  local module source keep=() index
  for module in $(grep -oP '^ +\K\w+(?= #\($)' "$1" | sort -u); do
    source="$(grep -lE "^module $module\b" "${files[@]}" | head -n 1)"
    source="${source:-$root/rtl/$module.sv}"
    keep+=("$module:$(grep -oP '^ *parameter +(\w+ +)*\K\w+(?= *=)' "$source" | paste -sd,)")
  done
  awk -v keep="${keep[*]}" '
    BEGIN {
      count = split(keep, entries, " ")
      for (i = 1; i <= count; i++) {
        split(entries[i], parts, ":")
        names = split(parts[2], list, ",")
        for (j = 1; j <= names; j++) declared[parts[1] "." list[j]] = 1
      }
    }
    /^ +[A-Za-z_][A-Za-z_0-9]* #\($/ { head = $0; module = $1; inside = 1; kept = 0; next }
    inside && /^ +\./ {
      name = $1
      sub(/^\./, "", name)
      sub(/\(.*/, "", name)
      if ((module "." name) in declared) { sub(/,$/, ""); line[++kept] = $0 }
      next
    }
    inside {
      if (kept == 0) {
        sub(/ #\($/, "", head)
        sub(/^ *\) */, "    ")
      }
      print head
      for (i = 1; i <= kept; i++) print line[i] (i < kept ? "," : "")
      inside = 0
    }
    { print }' "$1" > "$2"
  for index in "${!files[@]}"; do
    [ "${files[$index]}" != "$1" ] || files[index]="$2"
  done
}

# The modules that the netlists and wrappers instantiate and do not define.
undefined_modules() {
  comm -23 <(grep -ohP '^ +\Kwac_\w+(?= |$)' "${files[@]}" | sort -u) \
    <(grep -ohP '^module \K\w+' "${files[@]}" | sort -u)
}

# Verilator updates the outputs of the platform's UDP flops before a
# behavioral flop or macro on the same clock edge has sampled them, so data
# leaving the netlist arrives a cycle early. The flip-flops are modeled with
# nonblocking assignments in dv/gate/wac_gate_flops.sv instead, and a netlist
# with any other sequential cell fails.
flop_models() {
  local dir="$1" modeled used
  modeled="$(grep -oP '^`WAC_GATE_FLOP\(\K\w+|^module \K\w+' "$root/dv/gate/wac_gate_flops.sv")"
  awk -v skip="$modeled" '
    BEGIN { split(skip, names); for (i in names) modeled[names[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); drop = (name in modeled) }
    !drop { print }
    /^endmodule/ { drop = 0 }' "$cells"/*SEQ_RVT*.v > "$dir/seq_cells.v"
  used="$(grep -oP '^module \K\w+' "$dir/seq_cells.v" | grep -ohwFf - "${files[@]}" | sort -u)"
  [ -z "$used" ] || { problem="no model in wac_gate_flops.sv for $(echo $used)"; return 1; }
  models=("$root/dv/gate/wac_gate_flops.sv" "$dir/seq_cells.v")
  for file in "$cells"/*RVT*.v; do
    [[ "$file" == *SEQ_RVT* ]] || models+=("$file")
  done
}

# ==========================================================================
# GATE_TOP
# ==========================================================================
# The top-level testbench with the netlist in place of the RTL. WAC_GATE
# leaves out everything that reaches into the DUT. When the netlists hold the
# whole design, only the packages of rtl/ are read, and rtl/ is not an
# include folder, because Verilator would load a missing module from the RTL
# file of that name. Otherwise the netlists replace the RTL of their own
# modules alone, and the other units stay RTL. A wrapper with no netlist
# for its parameters calls $fatal, which must stop the build. Inlining is
# off, because its time grows faster than the netlist (3.3 s for 5,000 cells
# and 19.3 s for 10,000).
#
# Without inlining every cell is a member of its module's class, and GCC takes
# hours over a class with 168,083 members (wac_config_tables). GATE_CLANG names
# a clang++ that compiles the model instead. Verilator was configured for GCC,
# so its coroutine and precompiled header flags are replaced for clang.
gate_top() {
  local dir="$work/top" problem seed design files models file rtl replaced=("$top")
  local compiler=(-MAKEFLAGS OPT_FAST=-O1)
  if [ -n "${GATE_CLANG:-}" ]; then
    compiler+=(-MAKEFLAGS "CXX=$GATE_CLANG" -MAKEFLAGS "LINK=$GATE_CLANG"
               -MAKEFLAGS CFG_CXXFLAGS_COROUTINES=-std=gnu++20
               -MAKEFLAGS CFG_CXXFLAGS_PCH_I=-include-pch -MAKEFLAGS CFG_GCH_IF_CLANG=.gch)
  fi
  problem="$(missing verilator python3 ${GATE_CLANG:-})"
  [ -z "$problem" ] || { fail gate_top "$problem"; return; }
  seed="$(awk -v name="$test_name" '$1 == name { print $2 }' "$root/dv/tests/tests.list")"
  [ -n "$seed" ] || { fail gate_top "$test_name is not in dv/tests/tests.list"; return; }
  mkdir -p "$dir"
  gate_files "$dir" && flop_models "$dir" || { fail gate_top "$problem"; return; }
  rtl="$(undefined_modules)"
  if [ "$top" = wac_top ] && [ -z "$rtl" ]; then
    design=("$root/rtl/wac_pkg.sv" "$root/rtl/wac_rphi_pkg.sv" "$root/rtl/wac_fit_pkg.sv")
  else
    [ -z "$rtl" ] || echo "INFO gate_top $label: RTL of" $rtl
    grep -vE "/($(IFS='|'; echo "${replaced[*]}")).sv\$" "$root/rtl/wac.f" > "$dir/rtl.f"
    design=(-f "$dir/rtl.f")
  fi

  if ! { python3 "$root/tools/wac_tables.py" --out "$dir/tables" &&
         python3 "$root/tools/wac_tables.py" --out "$dir/tables/sector_m1" --sector=-1 &&
         python3 "$root/tools/wac_tables.py" --out "$dir/tables/sector_p1" --sector=1; } \
      > "$dir/tables.log" 2>&1; then
    fail gate_top "tables, see $dir/tables.log"
    return
  fi

  if ! measure gate_top "build" "$dir/build.log" \
      verilator --binary --timing --assert -j "$jobs" +define+WAC_GATE +define+WAC_CHECK_COUNTERS \
      --x-assign unique --x-initial unique --timescale 1ns/100fs -Wno-fatal -Wno-lint -Wno-style \
      -Werror-USERFATAL -fno-inline "${compiler[@]}" --top-module wac_tb_top \
      -Mdir "$dir/obj" -o wac_tb "${design[@]}" "${files[@]}" "${models[@]}" "$cells/empty.v" \
      -f "$root/rtl/wac_macros.f" -f "$root/dv/tb/tb.f"; then
    fail gate_top "build, see $dir/build.log"
    return
  fi

  measure gate_top "$test_name" "$dir/$test_name.log" \
    "$dir/obj/wac_tb" +TEST="$test_name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +TABLES="$dir/tables"
  if grep -q "^PASS $test_name\$" "$dir/$test_name.log"; then
    pass gate_top
  else
    fail gate_top "$(grep -m1 "^FAIL $test_name" "$dir/$test_name.log" ||
                     echo "no verdict from $test_name, see $dir/$test_name.log")"
  fi
}

# A wrapper for Icarus with the ports of its first part netlist, which picks
# a part by the parameters in the part's name (Layer_0_NumHyp_2).
flat_wrapper() {
  local module part parts=() words condition declarations=() index first=""
  module="$(grep -m1 -oP '^module \K\w+' "$1")"
  for part in "${files[@]}"; do
    [[ "$(basename "$part")" == "${module}_"*.v ]] && parts+=("$(basename "$part" .v)")
  done
  {
    for part in "${parts[@]}"; do
      IFS=_ read -ra words <<< "${part#"${module}"_}"
      condition=""
      for ((index = 0; index < ${#words[@]}; index += 2)); do
        condition+="${condition:+ && }${words[index]} == ${words[index + 1]}"
        [ -n "$first" ] || declarations+=("parameter ${words[index]} = ${words[index + 1]}")
      done
      if [ -z "$first" ]; then
        first="$part"
        awk -v part="$part" -v head="$module #($(IFS=,; echo "${declarations[*]}")) " '
          $1 == "module" && index($2, part "(") == 1 { sub(part, head); print; inside = 1; next }
          inside && /^ +(input|output) / { print }
          inside && /^endmodule/ { exit }' "$(dirname "$2")/$part.v"
      fi
      echo "  if ($condition) begin : gen_$part"
      echo "    $part u_netlist (.*);"
      echo "  end else"
    done
    echo "  begin : gen_none"
    echo "    initial \$fatal(1, \"no netlist of $module for its parameters\");"
    echo "  end"
    echo "endmodule"
  } > "$2"
}

# ==========================================================================
# GATE_RESET_X
# ==========================================================================
# Icarus starts every flop and macro word at X. The cells' specify blocks are
# skipped. Icarus 13 then copies the pins onto the delayed nets of the timing
# checks, and Icarus 12 leaves those nets at Z, so that no flop ever resets.
# A unit's netlist is checked alone, because Icarus does not read the RTL.
gate_reset_x() {
  local dir="$work/reset_x" problem verdict files replaced file unit=() read_files=()
  problem="$(missing iverilog vvp)"
  [ -z "$problem" ] || { fail gate_reset_x "$problem"; return; }
  iverilog -V 2>&1 | grep -qE 'version (1[3-9]|[2-9][0-9])\.' ||
    { fail gate_reset_x "Icarus Verilog 13 or later is needed"; return; }
  if [ "$top" != wac_top ]; then
    unit=("-DWAC_GATE_$(echo "${top#wac_}" | tr a-z A-Z)")
    grep -qE "^\`(ifdef|elsif) ${unit#-D}\$" "$root/dv/gate/wac_gate_reset_tb.sv" ||
      { fail gate_reset_x "the testbench takes no netlist of $top"; return; }
  fi
  mkdir -p "$dir"
  gate_files "$dir" || { fail gate_reset_x "$problem"; return; }

  # Icarus cannot read wac_rphi_pkg.sv, so a wrapper that imports it is
  # replaced by one with flat ports. For a unit alone, the testbench
  # instantiates those netlists under their new names instead.
  for file in "${files[@]}"; do
    if [[ "$file" == "$root/dv/gate/"* ]] && grep -q '^ *import wac_rphi_pkg::' "$file"; then
      flat_wrapper "$file" "$dir/$(basename "$file" .sv).v"
      read_files+=("$dir/$(basename "$file" .sv).v")
    else
      read_files+=("$file")
    fi
  done

  if ! measure gate_reset_x "build" "$dir/build.log" \
      iverilog -g2012 -gno-specify "${unit[@]}" -s wac_gate_reset_tb -o "$dir/wac_gate_reset.vvp" \
      -I "$root/rtl" "$root/rtl/wac_pkg.sv" "$root/rtl/wac_fit_pkg.sv" \
      "$root/dv/gate/wac_gate_reset_tb.sv" "${read_files[@]}" "$cells"/*RVT*.v "$cells/empty.v" \
      -c "$root/rtl/wac_macros.f"; then
    fail gate_reset_x "build, see $dir/build.log"
    return
  fi

  measure gate_reset_x "run" "$dir/run.log" vvp -n "$dir/wac_gate_reset.vvp"
  verdict="$(grep -m1 -E '^(PASS|FAIL) gate_reset_x' "$dir/run.log")"
  case "$verdict" in
    PASS*) pass gate_reset_x ;;
    FAIL*) fail gate_reset_x "${verdict#FAIL gate_reset_x: }" ;;
    *) fail gate_reset_x "no verdict, see $dir/run.log" ;;
  esac
}

# ==========================================================================
# NETLISTS
# ==========================================================================
# The full design, or units from make synth-unit, each in a folder of its own.
for netlist in "$@"; do
  top=""
  netlists=("$netlist")
  if [[ "$netlist" == *=* ]]; then
    top="${netlist%%=*}"
    IFS=, read -ra netlists <<< "${netlist#*=}"
    netlist=""
  elif [ -f "$netlist" ]; then
    top="$(grep -q '^module wac_top(' "$netlist" && echo wac_top ||
           grep -m1 -oP '^module \K\w+(?=\()' "$netlist")"
  fi
  for file in "${netlists[@]}"; do
    [ -f "$file" ] || continue
    echo "INFO ${top:-?}: $(grep -cE '^ +\w+_ASAP7_\w+ ' "$file") cells," \
         "$(grep -cE '^ +fake\w+ ' "$file") macros in $file"
  done
  label="${top:-$(echo "$netlist" | sed -nE 's|.*/flow_(\w+)/results/.*|\1|p')}"
  label="${label:-$netlist}"
  work="$build/${top:-missing}"
  for step in $steps; do
    case "$step" in
      gate_top | gate_reset_x) "$step" ;;
      *) fail "$step" "no such step" ;;
    esac
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
