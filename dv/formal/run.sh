#!/bin/bash
# Runs every proof under dv/formal and fails on any proof that does not pass.
set -u
out=${1:-build/formal}
shift
proofs=("$@")
limit=${FORMAL_TIMEOUT:-180}
export TMPDIR=${TMPDIR:-/tmp}

mkdir -p "$out"
failed=0
printf '%-22s %-18s %-18s %8s  %s\n' proof engine mode seconds result

for proof in "${proofs[@]}"; do
  sby_file=dv/formal/$proof.sby
  if [ ! -f "$sby_file" ]; then
    echo "$proof: missing $sby_file"
    failed=1
    continue
  fi
  rm -rf "$out/$proof" "$out/${proof}"_*
  start=$(date +%s)
  timeout "$limit" sby -f --prefix "$out/$proof" "$sby_file" > "$out/$proof.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ "$status" -eq 124 ]; then
    echo "$proof: timed out after $limit s (a time-out is a failure)"
    failed=1
  fi

  # One line per task, from the DONE line of each work directory
  tasks=$(sed -n 's/^\[tasks\]$/&/p' "$sby_file")
  if [ -n "$tasks" ]; then
    names=$(sed -n '/^\[tasks\]$/,/^$/p' "$sby_file" | sed '1d;/^$/d')
  else
    names=""
  fi
  for task in ${names:-.}; do
    if [ "$task" = . ]; then
      label=$proof
      logfile=$out/$proof/logfile.txt
      dir=$out/$proof
    else
      label=$proof.$task
      dir=$out/${proof}_$task
      logfile=$dir/logfile.txt
    fi
    engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' "$logfile" 2>/dev/null | head -n 1)
    mode=$(sed -n 's/^mode //p' "$dir/config.sby" 2>/dev/null | head -n 1)
    depth=$(sed -n 's/^depth //p' "$dir/config.sby" 2>/dev/null | head -n 1)
    case "$engine" in
      abc*) mode="$mode (pdr)" ;;
      *) [ "$mode" = prove ] && mode="k-induction k=$depth" || mode="$mode depth $depth" ;;
    esac
    result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$logfile" 2>/dev/null | tail -n 1)
    [ -n "$result" ] || result=NONE
    [ "$result" = PASS ] || failed=1
    task_seconds=$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: .* (\([0-9]*\))/\1/p' "$logfile" 2>/dev/null | head -n 1)
    printf '%-22s %-18s %-18s %8s  %s\n' "$label" "${engine:-none}" "$mode" "${task_seconds:-$seconds}" "$result"
  done
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED (a failed, undecided, missing or timed-out proof)"
  exit 1
fi
echo "formal: all proofs passed"
