#!/usr/bin/env bash
# =============================================================================
# check_format.sh
# Compare every RTL file with its Verible formatting
# =============================================================================
set -u -o pipefail

flags=rtl/lint/verible_format.flags
tool=${VERIBLE_FORMAT:-verible-verilog-format}

command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
[[ -s $flags ]] || { echo "missing format settings: $flags"; exit 1; }

mapfile -t files < <(find rtl -name '*.sv' | sort)
if (( ${#files[@]} == 0 )); then
  echo "no RTL files under rtl/"
  exit 1
fi

# The formatter output is compared rather than using --verify, because
# --verify exits 0 on a file that does not parse
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
failed=0
for file in "${files[@]}"; do
  out=$tmp/formatted.sv
  if ! "$tool" --flagfile="$flags" "$file" >"$out" 2>"$tmp/err"; then
    echo "FAIL format $file: the formatter stopped"
    cat "$tmp/err"
    failed=$((failed + 1))
  elif ! diff -u --label "$file" --label "$file (formatted)" "$file" "$out" >"$tmp/diff"; then
    echo "FAIL format $file: not formatted with $flags"
    head -n 40 "$tmp/diff"
    failed=$((failed + 1))
  fi
done

echo "format: ${#files[@]} files checked, $failed failed"
[[ $failed -eq 0 ]]
