#!/bin/sh
# Runs one proof (an .sby file and an optional task) and passes only on PASS.
set -u
spec=$1
out=$2
file=${spec%%:*}
task=${spec#*:}
[ "$task" = "$spec" ] && task=
dir=$(dirname "$file")
name=$(basename "$file" .sby)${task:+_$task}
log=$out/$name.log
mkdir -p "$out"
rm -rf "$out/$name"
start=$(date +%s)
(cd "$dir" && sby -f "$(basename "$file")" -d "$out/$name" $task) > "$log" 2>&1
rc=$?
status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -n 1)
[ -n "$status" ] || status=ERROR
[ $rc -eq 0 ] && [ "$status" = PASS ] || { [ "$status" = PASS ] && status=ERROR; }
printf '%-28s %-8s %4ss\n' "$name" "$status" $(( $(date +%s) - start )) | tee "$out/$name.status"
[ "$status" = PASS ]
