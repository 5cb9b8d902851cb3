#!/bin/sh
# ============================================================================
# synth.sh
# SG13G2 synthesis, flop count and pre-layout timing
# ============================================================================
set -eu

build=${1:-small}
out=${2:-build/synth}
top=gsf_top_$build
mkdir -p "$out"
start=$(date +%s)
rm -f "$out"/timing_*.rpt

# abc hangs when TERM is unset or dumb, or when TMPDIR is a long path
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb) export TERM=xterm ;;
esac

libs=$PDK_ROOT/ihp-sg13g2/libs.ref
cell_lib=$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macro_libs=$(ls "$libs"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib | tr '\n' ' ')
dont_use="-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2"
sources="-DGSF_SRAM_MACROS -Irtl/include -Irtl/common -f rtl/gsf_$build.f --top $top"

# ----------------------------------------------------------------------------
# Per-unit count with the hierarchy kept
# ----------------------------------------------------------------------------
yosys -q -l "$out/units.log" -p "
  read_liberty -lib $macro_libs;
  read_slang --keep-hierarchy $sources;
  hierarchy -check -top $top;
  synth -top $top;
  tee -q -o $out/units.json stat -hierarchy -json" > /dev/null &
units_pid=$!

# ----------------------------------------------------------------------------
# Flat generic synthesis, then mapping to the standard cells
# ----------------------------------------------------------------------------
# The default abc scripts, in synth and in the cell mapping, ran for more
# than 20 minutes on the CRC logic without finishing, so synth skips abc and
# one light delay-oriented mapping is made with the cell library
printf '%s\n' 'strash' 'map -D 15625' 'topo' 'stime -c' 'upsize -c' 'dnsize -c' > "$out/abc.script"
printf 'set_driving_cell sg13g2_buf_4\nset_load 6.0\n' > "$out/abc.constr"
abs_out=$(cd "$out" && pwd)

yosys -q -l "$out/synth.log" -p "
  read_liberty -lib $macro_libs;
  read_slang $sources;
  hierarchy -check -top $top;
  synth -flatten -noabc -top $top;
  tee -q -o $out/generic.txt stat;

  rename -wire;
  dfflibmap -liberty $cell_lib $dont_use;
  opt;
  setundef -zero;
  abc -script $abs_out/abc.script -D 15625 -constr $abs_out/abc.constr -liberty $cell_lib $dont_use;
  splitnets;
  opt_clean -purge;
  hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO;
  insbuf -buf sg13g2_buf_1 A X;
  opt_clean -purge;
  tee -q -o $out/mapped.txt stat -liberty $cell_lib;
  write_verilog -noattr -noexpr -nohex -nodec $out/$top.v" > /dev/null

units_status=0
wait $units_pid || units_status=$?

# ----------------------------------------------------------------------------
# Fanout repair and timing
# ----------------------------------------------------------------------------
GSF_TOP=$top GSF_NETLIST=$out/$top.v GSF_SDC=syn/gsf.sdc \
  GSF_REPAIRED=$out/${top}_buffered.v \
  openroad -no_init -no_splash -exit syn/repair.tcl > "$out/repair.log" 2>&1

# The unbuffered netlist is timed at the slow corner only, for comparison
sta_pids=""
for run in slow:$top slow:${top}_buffered fast:${top}_buffered; do
  corner=${run%%:*}
  netlist=${run#*:}
  GSF_CORNER=$corner GSF_TOP=$top GSF_NETLIST=$out/$netlist.v GSF_SDC=syn/gsf.sdc \
    sta -no_init -no_splash -exit syn/sta.tcl > "$out/timing_${corner}_$netlist.rpt" 2>&1 &
  sta_pids="$sta_pids $!"
done
for pid in $sta_pids; do
  wait "$pid"
done

# OpenSTA can stop on a script error and still exit with status 0
for report in "$out"/timing_*.rpt; do
  if ! grep -q '^failing endpoints (min)' "$report"; then
    echo "synth.sh: $report is incomplete" >&2
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
flop_bits=$(awk '$NF ~ /^\$_.*DFF.*_$/ { sum += $1 } END { print sum + 0 }' "$out/generic.txt")

{
  echo "$top flop bits, flat generic netlist"
  echo "  total $flop_bits"

  echo "flop bits and SRAM macros per unit, hierarchy kept"
  jq -r '
    def count(pattern; field): [.num_cells_by_type // {} | to_entries[]
      | select(.key | test(pattern)) | .value[field] | tonumber] | add // 0;
    .modules | to_entries[]
    | (.key | sub("^\\\\[^$]*\\$[^.]*\\.u_top"; "u_top")) as $path
    | if $path == "u_top" then
        "  top \(.value | count("^\\$_.*DFF.*_$"; "count")) \(.value | count("^RM_IHPSG13_"; "count"))",
        "  u_top-glue \(.value | count("^\\$_.*DFF.*_$"; "local_count")) 0"
      elif ($path | test("^u_top\\.([^.]+|g_link\\[[0-9]+\\]\\.[^.]+)$")) then
        "  \($path | sub("^u_top\\."; "")) \(.value | count("^\\$_.*DFF.*_$"; "count")) \(.value | count("^RM_IHPSG13_"; "count"))"
      else empty end' "$out/units.json" | sort

  echo "SRAM macros"
  awk '$NF ~ /^RM_IHPSG13_/ { print "  " $NF " " $1 }' "$out/generic.txt"

  for report in "$out"/timing_*.rpt; do
    echo "timing, $(basename "$report" .rpt)"
    grep -E '^(worst slack|tns|failing endpoints)' "$report" | sed 's/^/  /'
  done

  echo "run time $(($(date +%s) - start)) s"
} | tee "$out/summary.txt"

# The small build holds at most 24,000 flop bits
if [ "$build" = small ] && [ "$flop_bits" -gt 24000 ]; then
  echo "synth.sh: $flop_bits flop bits, over the limit of 24,000" >&2
  exit 1
fi

# A failed per-unit run must fail the target even though the rest completed
exit "$units_status"
