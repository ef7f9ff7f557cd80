#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh : run every SymbiYosys proof and summarize the results
# ============================================================================
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <output folder>" >&2
  exit 2
fi

out=$(realpath -m "$1")
here=$(cd "$(dirname "$0")" && pwd)

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc boolector yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "error: $tool is not on PATH" >&2
    missing=1
  fi
done
[ $missing -eq 0 ] || exit 1

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# sby takes the [files] paths from the folder it is started in.
rm -rf "$out"
mkdir -p "$out"
cd "$here"

names=()
pids=()
for sby in *.sby; do
  name=${sby%.sby}
  sby -f --prefix "$out/$name" "$sby" >"$out/$name.log" 2>&1 &
  names+=("$name")
  pids+=($!)
done

failed=0
for k in "${!names[@]}"; do
  if ! wait "${pids[$k]}"; then
    echo "error: sby failed on ${names[$k]}.sby, see $out/${names[$k]}.log" >&2
    failed=1
  fi
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# A task without a status file never ran, and counts as failed.
passed_count=0
failed_count=0

printf '%-24s %-8s %-28s %8s\n' proof result kind seconds
for name in "${names[@]}"; do
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$name.sby" | awk '{print $1}')
  if [ -z "$tasks" ]; then
    dirs=("$out/$name")
  else
    dirs=()
    for task in $tasks; do
      dirs+=("$out/${name}_$task")
    done
  fi

  for dir in "${dirs[@]}"; do
    proof=${dir##*/}
    result=MISSING
    kind=-
    seconds=-
    if [ -f "$dir/status" ]; then
      result=$(awk 'NR == 1 {print $1}' "$dir/status")
      depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby")
      mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby")
      seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" | tail -n 1)
      if grep -q 'successful proof by k-induction' "$dir/logfile.txt"; then
        kind="k-induction, depth ${depth:-20}"
      elif grep -q '(abc pdr) returned PASS' "$dir/logfile.txt"; then
        kind="PDR, unbounded"
      elif [ "$mode" = bmc ]; then
        kind="bounded, depth ${depth:-20}"
      fi
    fi
    if [ "$result" = PASS ]; then
      passed_count=$((passed_count + 1))
    else
      failed_count=$((failed_count + 1))
    fi
    printf '%-24s %-8s %-28s %8s\n' "$proof" "$result" "$kind" "${seconds:--}"
  done
done

echo "$passed_count passed, $failed_count failed"
[ $failed -eq 0 ] && [ $failed_count -eq 0 ]
