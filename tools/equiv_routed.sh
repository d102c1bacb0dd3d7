#!/usr/bin/env bash
# Proof that a routed netlist equals its RTL at the same parameters.
# tools/equiv_routed.sh TOP FILE_LIST NETLIST STAGES_DIR WORK_DIR PARAMETERS WALL_SECONDS LIBERTY...
# PARAMETERS holds names and values, as VERILOG_TOP_PARAMS of the flow gives them.
set -u -o pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
parameters=$6
wall=$7
shift 7
libraries=("$@")

fail() {
    echo "FAIL equivalence: $*"
    echo "0 passed, 1 failed"
    exit 1
}

for input in "$file_list" "$netlist" "$stages" "${libraries[@]}"; do
    [ -e "$input" ] || fail "missing $input"
done

# eqcheck refuses symbolic links in its paths and inputs in its working folder
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in"

sources=()
while read -r word; do
    case "$word" in
    "" | +* | -*) ;;
    *) sources+=("$(realpath "$word")") ;;
    esac
done < <(tr -s ' \t' '\n\n' < "$file_list")

parameter_flags=()
set -- $parameters
while [ $# -ge 2 ]; do
    parameter_flags+=(-G "$1=$2")
    shift 2
done

library_flags=()
for library in "${libraries[@]}"; do
    library_flags+=(--lib "$(realpath "$library")")
done

gatesyn ref --top "$top" "${library_flags[@]}" -D TBT_SYNTH_MACROS "${parameter_flags[@]}" \
    --findings "$work/in/ref.found" -o "$work/in/ref.v" "${sources[@]}" > "$work/ref.log" 2>&1 ||
    fail "no reference written, see $work/ref.log"

cp "$netlist" "$work/in/net.v"
cp -r "$(realpath "$stages")" "$work/in/stages"

{
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    separator=""
    for library in "${libraries[@]}"; do
        printf "%s'%s'" "$separator" "$(realpath "$library")"
        separator=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    # Cells with no function that the routed netlist may still hold
    echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"
    echo "budget_wall_s: $wall"
    # A run past this ends with no answer rather than taking the shared machine's memory
    echo "budget_rss_gb: 12"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
} > "$work/job.yaml"

cd "$work" || fail "cannot enter $work"
eqcheck --config job.yaml > run.log 2>&1
status=$?
tail -n 20 run.log
if [ $status -eq 0 ]; then
    echo "PASS equivalence: $netlist equals $top at ${parameters:-its default parameters}"
    echo "1 passed, 0 failed"
    exit 0
fi
fail "eqcheck exit $status (1 not equal, 2 no answer, 3 to 5 refused or not run), see $work/run.log"
