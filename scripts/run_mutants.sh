#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh
# Apply each joined mutant to a copy and run its test
# =============================================================================
set -u -o pipefail

table=dv/mutants/mutants.tsv
joined=dv/mutants/joined.txt

# One mutant: apply it to a copy and run its test
run_one() {
  local out=$1 want=$2
  local id unit file line class old new test
  while IFS=$'\t' read -r id unit file line class old new test; do
    [[ $id == "$want" ]] && break
  done <"$table"

  # The product must pass the named test in the reference build, because a
  # failure of the mutant would otherwise show nothing
  local kind first second product
  read -r kind first second <<<"$test"
  if [[ $kind == unit ]]; then
    product=$(grep -E "^(PASS|FAIL) unit $first $second seed=" \
      "$reference/results/unit_${first}_${second}.txt" 2>/dev/null)
  else
    product=$(grep -E "^(PASS|FAIL) top $first $second seed=" \
      "$reference/results/top_${first}.txt" 2>/dev/null)
  fi
  if [[ -z $product ]] || grep -q '^FAIL' <<<"$product"; then
    echo "$id BROKEN the product does not pass $test in $reference/results"
    return
  fi

  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts "$copy/"

  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id BROKEN line gone"
    return
  fi

  local res
  if [[ $kind == unit ]]; then
    # Start from the product's own unit build, so only the files that the
    # change touches are compiled again
    (cd "$copy" && UNIT_REFERENCE=$reference/unit_${first}_${second}/obj \
      scripts/run_unit.sh "$first" "$second" mbuild >run.log 2>&1)
    res=$copy/mbuild/results/unit_${first}_${second}.txt
  else
    # Start from the product's own top build, so only the changed split
    # files are compiled again
    (cd "$copy" && TOP_REFERENCE=$reference/top_$first/obj \
      scripts/run_top.sh "$first" mbuild "$second" >run.log 2>&1)
    res=$copy/mbuild/results/top_${first}.txt
  fi

  if [[ ! -s $res ]] || grep -q ' build$' "$res"; then
    echo "$id BROKEN does not build or did not run"
  elif grep '^FAIL' "$res" | grep -vq 'rc=124'; then
    echo "$id killed by $test"
    rm -rf "$copy"
  else
    echo "$id SURVIVED $test: $old -> $new"
  fi
}

if [[ ${1:-} == --one ]]; then
  reference=$(realpath "$4")
  run_one "$2" "$3"
  exit 0
fi

out=${1:-build}/mutants
mkdir -p "$out"
reference=$(realpath "${1:-build}")

# JOBS mutants at a time, one compile job each. A mutant compiles only a few
# files and spends much of its time in Verilator and its test, which use one
# core each.
jobs=${JOBS:-$(nproc)}
export JOBS=1

# Joined rows only, less those proved equivalent
equivalent=dv/mutants/equivalent.txt
ids=$(awk -F'\t' 'NR > 0 && $1 !~ /^#/ && $1 != "id" {print $1 "\t" $2}' "$table" |
      while IFS=$'\t' read -r id unit; do grep -qxF "$unit" "$joined" && echo "$id"; done)
for id in $ids; do
  proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$equivalent")
  [[ -n $proof ]] && echo "$id equivalent, proved by $proof"
done
ids=$(for id in $ids; do awk -F'\t' -v id="$id" '$1 == id {found = 1} END {exit found}' "$equivalent" && echo "$id"; done)

# Waived survivors, at most two, each with its reason
waived=dv/mutants/waived.txt
if (( $(grep -vc '^#' "$waived") > 2 )); then
  echo "more than two waived mutants in $waived"
  exit 1
fi
for id in $ids; do
  reason=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waived")
  [[ -n $reason ]] && echo "$id waived: $reason"
done
ids=$(for id in $ids; do awk -F'\t' -v id="$id" '$1 == id {found = 1} END {exit found}' "$waived" && echo "$id"; done)

# Mutants tested at the top level first, as they take longest
ids=$(for id in $ids; do
        awk -F'\t' -v id="$id" '$1 == id {print ($8 ~ /^top/ ? 0 : 1), id}' "$table"
      done | sort -k1,1n -s | awk '{print $2}')
printf '%s\n' $ids | xargs -P "$jobs" -I{} "$0" --one "$out" {} "$reference" | tee "$out/summary.txt"

killed=$(grep -c ' killed ' "$out/summary.txt")
survived=$(grep -c ' SURVIVED ' "$out/summary.txt")
broken=$(grep -c ' BROKEN ' "$out/summary.txt")
echo "mutants: $killed killed, $survived survived, $broken broken"
[[ $survived -eq 0 && $broken -eq 0 && $killed -gt 0 ]]
