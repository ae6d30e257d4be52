#!/usr/bin/env bash
# Row detector unit tests over the build corners
set -uo pipefail
cd "$(dirname "$0")/../../.."

BUILDS=(
  "ISI_MEM=4 LLR_W=6 WINDOWS=8"
  "ISI_MEM=2 LLR_W=5 WINDOWS=2"
  "ISI_MEM=3 LLR_W=7 WINDOWS=7"
  "ISI_MEM=4 LLR_W=5 WINDOWS=2"
  "ISI_MEM=2 LLR_W=7 WINDOWS=8"
  "ISI_MEM=4 LLR_W=7 WINDOWS=8"
)
# The default build's case in dv/tests/cases is this runner's vector file for seed 1.
SEED=${SEED:-1}
passed=0
failed=0
mkdir -p build/row

record() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
    echo "row: $2 passed"
  else
    failed=$((failed + 1))
    echo "row: $2 FAILED"
  fi
}

for cfg in "${BUILDS[@]}"; do
  eval "$cfg"
  name="row_isi${ISI_MEM}_llr${LLR_W}_win${WINDOWS}.txt"
  reset=""
  [ "$WINDOWS" -eq 8 ] && [ "$LLR_W" -eq 6 ] && reset="--reset"
  echo "row: build $cfg"

  # Write the model's vectors for this build
  python3 dv/unit/row/gen_vectors.py --isi-mem "$ISI_MEM" --llr-w "$LLR_W" \
    --windows "$WINDOWS" --seed "$SEED" $reset --out "build/row/$name" || { record 1 "$cfg model"; continue; }

  # Replay them in both simulators
  make --no-print-directory unit-row CFG="$cfg" SEED="$SEED" > "build/row/sim_${name%.txt}.log" 2>&1
  record $? "$cfg simulator"
  tail -n 1 "build/row/sim_${name%.txt}.log"
  make --no-print-directory vunit-row CFG="$cfg" SEED="$SEED" > "build/row/vsim_${name%.txt}.log" 2>&1
  record $? "$cfg Verilator"
  grep -E "^[0-9]+ passed" "build/row/vsim_${name%.txt}.log"

  # Run the Verilator model again from random initial flop values
  if [ "$WINDOWS" -eq 8 ] && [ "$LLR_W" -eq 7 ]; then
    for seed in 3 4; do
      build/vunit-row/sim +verilator+seed+"$seed" +verilator+rand+reset+2 \
        > "build/row/vsim_random${seed}_${name%.txt}.log" 2>&1
      record $? "$cfg Verilator random initial state, seed $seed"
    done
  fi
done

echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
