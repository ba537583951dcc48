#!/usr/bin/env bash
# Decision agreement of the RTL tree engines with onnxruntime, for one candidate set and its models.
# Usage: dv/agreement/run.sh [BUILD_DIR [SET]]   (run from the repository root; SET is main,
# heldout, ens1, ens1-heldout or ens1-f)
set -euo pipefail

BUILD=${1:-build}
SET=${2:-main}
case $SET in
  main) MODELS="a b"; OUT=$BUILD/model ;;
  heldout) MODELS="c"; OUT=$BUILD/model_heldout ;;
  ens1) MODELS="d"; OUT=$BUILD/model_ens1 ;;
  ens1-heldout) MODELS="e"; OUT=$BUILD/model_ens1_heldout ;;
  ens1-f) MODELS="f"; OUT=$BUILD/model_ens1_f ;;
  *) echo "unknown candidate set $SET"; exit 1 ;;
esac
JOBS=${NPROC:-2}
VENV=$BUILD/model_venv
PY=$VENV/bin/python
HARNESS=$BUILD/agreement_vl
start=$(date +%s)
mkdir -p "$BUILD" "$OUT"

# SHARED ENVIRONMENT AND HARNESS
# Both sets use one environment and one harness build. A lock keeps two runs started side by
# side from installing or building into the same folder at once.
exec 9>"$BUILD/agreement.lock"
flock 9
if [ ! -x "$PY" ]; then
  python3 -m venv "$VENV"
fi
"$PY" -m pip install --quiet --disable-pip-version-check -r dv/model/requirements.txt

sources=$(grep -v '^#' dv/agreement/tb.f)
binary=$HARNESS/Vtb_agreement
# shellcheck disable=SC2086
if [ ! -x "$binary" ] || [ -n "$(find $sources dv/agreement/tb.f -newer "$binary")" ]; then
  mkdir -p "$HARNESS"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
      --x-assign unique --x-initial unique -j "$JOBS" -f dv/agreement/tb.f \
      --top-module tb_agreement -Mdir "$HARNESS" >"$HARNESS/build.log" 2>&1; then
    tail -n 40 "$HARNESS/build.log"
    exit 1
  fi
  touch "$binary"
fi
flock -u 9

status=0

# ARITHMETIC AND LAYOUT CHECKS, THEN CANDIDATES, MODELS AND IMAGES
"$PY" dv/model/selfcheck.py || status=1
# A mismatch with the committed images fails the run, but the measurement still goes on with
# the images rebuilt here, because they belong to the ONNX models rebuilt here.
"$PY" dv/model/train.py --set "$SET" --out "$OUT" || status=1

# RTL RESULTS AND COMPARISON
for model in $MODELS; do
  image=$OUT/model_bank_$model.hex
  "$binary" +features="$OUT/eval_features.hex" +image="$image" \
    +scores="$OUT/rtl_scores_$model.txt" || status=1
  "$PY" dv/agreement/compare.py --data "$OUT" --model "$model" --image "$image" \
    --scores "$OUT/rtl_scores_$model.txt" | tee "$OUT/agreement_$model.txt" || status=1
done

echo "agreement run of set $SET took $(($(date +%s) - start)) s"
exit $status
