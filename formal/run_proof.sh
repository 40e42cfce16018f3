#!/bin/sh
# Runs one proof (unit:task) and writes its status and time beside its work folder
set -u
unit=${1%%:*}
task=${1#*:}
out=$2
sby=$3
name=${unit}_${task}
start=$(date +%s)
rm -f "$out/$name.result"
( cd "formal/$unit" && TMPDIR=/tmp "$sby" -f -d "$out/$name" "$unit.sby" "$task" ) > "$out/$name.log" 2>&1
status=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null || echo ERROR)
echo "$status $(( $(date +%s) - start ))" > "$out/$name.result"
