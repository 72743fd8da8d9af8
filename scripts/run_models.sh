#!/usr/bin/env bash
# =============================================================================
# run_models.sh
# Check the Murphi protocol models with Rumur
# =============================================================================
set -euo pipefail

out=${1:-build/model}
threads=${MODEL_THREADS:-4}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur is not installed (Debian package rumur)"; exit 1; }

for model in cxs_activation go_back_n selective_replay; do
  rumur "dv/model/$model.m" --threads "$threads" --output "$out/$model.c"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  timeout 300 "$out/$model" | tee "$out/$model.log"
done

# Planted protocol faults, each caught by the check it names
python3 dv/model/check_faults.py "$out/faults"
