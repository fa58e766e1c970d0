#!/usr/bin/env bash
# Applies every mutant of mutants.tsv to its own copy of the RTL and runs the test named for it.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waived=dv/mutants/waived.tsv
work=build/mutants
jobs=${MUTANT_JOBS:-4}
rm -rf "$work"
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id
  local indent name seed
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # APPLY
  # The drawn line is found by its text, nearest to where it was drawn
  line=$(awk -v text="$old" -v drawn="$line" '
    { sub(/^[[:space:]]+/, "") }
    $0 == text { distance = (FNR > drawn) ? FNR - drawn : drawn - FNR
                 if (best == "" || distance < best) { best = distance; found = FNR } }
    END { print found }' "$file")
  if [[ -z "$line" ]]; then
    echo "$id gone"
    return
  fi
  indent=$(sed -n "${line}p" "$file" | sed 's/[^[:space:]].*//')
  awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' "$file" \
    > "$dir/$file"
  sed "s#^rtl/#$dir/rtl/#" rtl/apf.f > "$dir/apf.f"

  # BUILD AND RUN
  if [[ $test == eqy* ]]; then
    # Equivalence of the mutated unit with the original, for mutants in unreachable logic.
    # eqy:NET,NET leaves the listed nets out of the matching, so the logic through them is
    # compared from registers and ports rather than from cut points.
    name=$(basename "$file" .sv)
    {
      echo "[gold]"
      echo "read_slang $(sed "s#^#$PWD/#" rtl/apf.f | tr '\n' ' ') --top $name"
      echo "prep -top $name"
      echo "[gate]"
      echo "read_slang $(sed "s#^#$PWD/#" "$dir/apf.f" | tr '\n' ' ') --top $name"
      echo "prep -top $name"
      if [[ $test == eqy:* ]]; then
        echo "[match $name]"
        local nets=${test#eqy:}
        for net in ${nets//,/ }; do
          echo "gold-nomatch $net*"
          echo "gate-nomatch $net*"
        done
      fi
      echo "[strategy sat]"
      echo "use sat"
      echo "depth 5"
    } > "$dir/check.eqy"
    if timeout 1800 eqy -j 4 -f "$dir/check.eqy" -d "$dir/eqy" > "$dir/run.log" 2>&1; then
      echo "$id equivalent"
    elif grep -q "failed to prove\|Failed to prove\|not equivalent" "$dir/run.log"; then
      echo "$id survived"
    else
      echo "$id error"
    fi
  elif [[ $test == unit-* ]]; then
    name=${test#unit-}
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
        -f "$dir/apf.f" "dv/unit/apf_${name}_tb.sv" --top-module "apf_${name}_tb" \
        -Mdir "$dir/obj" -o sim > "$dir/build.log" 2>&1; then
      echo "$id no-build"
      return
    fi
    timeout 900 "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1 || true
    if grep -Eq ' 0 failed' "$dir/run.log" && ! grep -q 'Assertion failed' "$dir/run.log"; then
      echo "$id survived"
    elif grep -Eq ' [1-9][0-9]* failed|Assertion failed' "$dir/run.log"; then
      echo "$id killed"
    else
      echo "$id error"
    fi
  else
    name=${test%:*}
    seed=1
    [[ $test == *:* ]] && seed=${test#*:}
    if ! make -s sim-build SIM_DIR="$dir/sim" SIM_RTL="-f $dir/apf.f" SIM_JOBS=2 SIM_OPT=-O1 \
        > "$dir/build.log" 2>&1; then
      echo "$id no-build"
      return
    fi
    timeout 900 "$dir/sim/obj/Vapf_tb_top" "+TEST=$name" "+seed=$seed" +verilator+rand+reset+2 \
      "+verilator+seed+$seed" > "$dir/run.log" 2>&1 || true
    if grep -q "^TEST PASSED" "$dir/run.log"; then
      echo "$id survived"
    elif grep -Eq "^TEST FAILED|Assertion failed" "$dir/run.log"; then
      echo "$id killed"
    else
      echo "$id error"
    fi
  fi
}
export -f run_one
export work

# Every named test must pass on the unchanged design, or its kills mean nothing
base=$work/base
mkdir -p "$base"
make -s sim-build SIM_DIR="$base/sim" SIM_OPT=-O1 > "$base/build.log" 2>&1 || { echo "mutants: the testbench does not build"; exit 1; }
base_fail=0
for test in $(tail -n +2 "$table" | cut -f8 | sort -u); do
  case $test in
    eqy*) ;;
    unit-*)
      make -s "$test" BUILD="$base" > "$base/$test.log" 2>&1 || { echo "base $test fails"; base_fail=1; }
      ;;
    *)
      name=${test%:*}
      seed=1
      [[ $test == *:* ]] && seed=${test#*:}
      timeout 900 "$base/sim/obj/Vapf_tb_top" "+TEST=$name" "+seed=$seed" +verilator+rand+reset+2 \
        "+verilator+seed+$seed" > "$base/$name.$seed.log" 2>&1 || true
      grep -q "^TEST PASSED" "$base/$name.$seed.log" || { echo "base $test fails"; base_fail=1; }
      ;;
  esac
done
if [[ $base_fail -ne 0 ]]; then
  echo "mutants: a named test fails on the unchanged design"
  exit 1
fi

# Waived rows are not run; at most two may be waived
if [[ $(grep -c . "$waived") -gt 2 ]]; then
  echo "mutants: more than two rows are waived"
  exit 1
fi
{
  tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line old new test; do
    if grep -q "^$id"$'\t' "$waived"; then
      echo "$id waived" >&3
      continue
    fi
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _
} 3>&1 | sort | tee "$work/results.txt"

# SUMMARY
killed=$(grep -c ' killed$' "$work/results.txt" || true)
survived=0
failed=0
while read -r id result; do
  case $result in
    killed | equivalent) ;;
    waived) echo "$id waived: $(grep "^$id"$'\t' "$waived" | cut -f2)" ;;
    survived) survived=$((survived + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$work/results.txt"
equivalent=$(grep -c ' equivalent$' "$work/results.txt" || true)
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived unwaived, $failed not run to a verdict"
[[ $survived -eq 0 && $failed -eq 0 ]]
