#!/usr/bin/env bash
# Check the FRER Murphi models
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${BUILD_DIR:-$root/build}/model"
limit=300
threads=${MODEL_THREADS:-4}

for tool in rumur gcc timeout; do
  command -v "$tool" >/dev/null || { echo "model: $tool not found"; exit 1; }
done
mkdir -p "$out"

# Run one model with constants replaced: name, model file, then NAME=VALUE pairs
run() {
  local name="$1" model="$2"
  shift 2
  local src="$out/$name.m"
  cp "$root/model/$model" "$src"
  for setting in "$@"; do
    local key="${setting%%=*}" value="${setting#*=}"
    grep -q "^  $key : [0-9]*;" "$src" || { echo "model: $name has no constant $key"; exit 1; }
    sed -i "s/^  $key : [0-9]*;/  $key : $value;/" "$src"
  done
  echo "== $name ($model $*)"
  rumur --threads "$threads" "$src" -o "$out/$name.c"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  local status=0
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo "model: $name ran past $limit s"
    exit 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    grep -E "failed|deadlock|Invariant" "$out/$name.log" | head -5 || true
    echo "model: $name found an error, trace in $out/$name.log"
    exit 1
  fi
  grep -E "^\s+[0-9]+ states" "$out/$name.log" | tail -1
}

run msgs_h4 frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=1 Aside=1
run msgs_h2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=1
run msgs_h2_a2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=2
run msgs_h2_s2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=2 CutThrough=1 Aside=1
run msgs_h2_s3 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=3 CutThrough=1 Aside=1
run pipe_h2 frer_pipe.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 MaxRecords=2 BothLost=0 Aside=1 BackToBack=0
run pipe_h3 frer_pipe.m History=3 MaxSkew=2 LiveWindow=4 Slots=1 CutThrough=0 Aside=1
run msgs_h2_std frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=1 Standard=1
run msgs_h4_stray frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=0 Aside=1 Strays=1
run msgs_h4_stray_std frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=0 Aside=1 Strays=1 Standard=1
run pipe_h2_std frer_pipe.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 MaxRecords=2 BothLost=0 Aside=1 BackToBack=0 Standard=1
echo "model: all models passed"
