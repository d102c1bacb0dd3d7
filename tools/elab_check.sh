#!/usr/bin/env bash
# Elaboration check of one build: elab_check.sh TOP FILE_LIST REPORT_DIR [OPTIONS...]
set -u

top=$1
files=$2
dir=$3
shift 3

mkdir -p "$dir/lists"
rm -f "$dir"/lists/*.txt
log=$dir/gatesyn_lint.log

gatesyn lint --top "$top" --rules chip --no-latches --clock clk --reset rst_n \
    --lists "$dir/lists/" -f "$files" "$@" > "$log" 2>&1
status=$?

findings=$(grep -E '^(Warning|ERROR|Error):' "$log")
if [ -n "$findings" ]; then
    echo "$findings"
    status=1
fi

# The lists are the report. A missing one means the check did not run.
for name in latch init unlike seq; do
    if [ ! -f "$dir/lists/$name.txt" ]; then
        echo "missing report $dir/lists/$name.txt"
        status=1
    fi
done

# No latches, no start values in the RTL, nothing that a simulator runs otherwise
for name in latch init unlike; do
    if [ -s "$dir/lists/$name.txt" ]; then
        echo "$name.txt:"
        head -20 "$dir/lists/$name.txt"
        status=1
    fi
done

[ "$status" -eq 0 ] || echo "elaboration check of $top failed, log $log"
exit "$status"
