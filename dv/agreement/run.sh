#!/usr/bin/env bash
# Decision agreement of the RTL tree engines with onnxruntime, for both test models.
# Usage: dv/agreement/run.sh [BUILD_DIR]   (run from the repository root)
set -euo pipefail

BUILD=${1:-build/model}
VENV=$BUILD/venv
PY=$VENV/bin/python
start=$(date +%s)

# PYTHON ENVIRONMENT
if [ ! -x "$PY" ]; then
  python3 -m venv "$VENV"
fi
"$PY" -m pip install --quiet --disable-pip-version-check -r dv/model/requirements.txt

status=0

# ARITHMETIC AND LAYOUT CHECKS, THEN CANDIDATES, MODELS AND IMAGES
"$PY" dv/model/selfcheck.py || status=1
# A mismatch with the committed images fails the run, but the measurement still goes on with
# the images rebuilt here, because they belong to the ONNX models rebuilt here.
"$PY" dv/model/train.py --out "$BUILD" || status=1

# RTL HARNESS
mkdir -p "$BUILD/vl"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    --x-assign unique --x-initial unique -j "$(nproc)" -f dv/agreement/tb.f \
    --top-module tb_agreement -Mdir "$BUILD/vl" >"$BUILD/vl/build.log" 2>&1; then
  tail -n 40 "$BUILD/vl/build.log"
  exit 1
fi

for model in a b; do
  image=$BUILD/model_bank_$model.hex
  "$BUILD/vl/Vtb_agreement" +features="$BUILD/eval_features.hex" +image="$image" \
    +scores="$BUILD/rtl_scores_$model.txt" || status=1
  "$PY" dv/agreement/compare.py --data "$BUILD" --model $model --image "$image" \
    --scores "$BUILD/rtl_scores_$model.txt" | tee "$BUILD/agreement_$model.txt" || status=1
done

echo "agreement run took $(($(date +%s) - start)) s"
exit $status
