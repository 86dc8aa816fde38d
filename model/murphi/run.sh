#!/usr/bin/env bash
# Check Murphi protocol models with rumur
# usage: model/murphi/run.sh [MODEL.m [BUILD_DIR]]  (no model: every model here, BUILD_DIR
# defaults to $BUILD/model)
# MODEL_THREADS sets the verifier's threads (default: every hardware thread)
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)

# Run every model of this folder in turn
if [ $# -eq 0 ]; then
  for model in "$here"/*.m; do
    "$0" "$model"
  done
  exit 0
fi

model=$1
build=${2:-${BUILD:-build}/model}
name=$(basename "$model" .m)

# Check the tools first
for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

# Generate and compile the verifier
mkdir -p "$build"
echo "model: generating verifier for $model"
rumur ${MODEL_THREADS:+--threads "$MODEL_THREADS"} --output "$build/$name.c" "$model"
echo "model: compiling $build/$name"
cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

# Run it and keep the log
echo "model: checking $name"
set +e
"$build/$name" | tee "$build/$name.log"
rc=${PIPESTATUS[0]}
set -e
if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
  echo "model: $name FAILED"
  exit 1
fi

# A cover statement that the run never reached fails it too
if grep -q 'hit 0 times' "$build/$name.log"; then
  grep 'hit 0 times' "$build/$name.log"
  echo "model: $name FAILED, cover not reached"
  exit 1
fi
echo "model: $name passed"
