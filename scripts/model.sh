#!/usr/bin/env bash
# Check the FRER Murphi models
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${BUILD_DIR:-$root/build}/model"
limit=${MODEL_CPU_LIMIT:-300}
threads=${MODEL_THREADS:-1}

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

  # Bound the processor time, and stop a run that a busy machine stretches
  # far past it on the wall clock
  local status=0 start end
  start=$(date +%s)
  (ulimit -t "$limit"; exec timeout $((limit * 4)) "$out/$name") >"$out/$name.log" 2>&1 || status=$?
  end=$(date +%s)
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ] || [ "$status" -eq 152 ]; then
    echo "model: $name ran past $limit s of processor time or $((limit * 4)) s in all"
    exit 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    grep -E "failed|deadlock|Invariant" "$out/$name.log" | head -5 || true
    echo "model: $name found an error, trace in $out/$name.log"
    exit 1
  fi
  local states
  states=$(grep -E "^\s+[0-9]+ states" "$out/$name.log" | tail -1 | awk '{print $1}')
  echo "model: $name passed, $states states, $((end - start)) s on the wall clock"
}

run msgs_h4 frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=1 Aside=1
run msgs_h2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=1
run msgs_h2_late frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=1 LateReset=1
run msgs_h2_a2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=2
run msgs_h2_s2 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=2 CutThrough=1 Aside=1
run msgs_h2_s3 frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=3 CutThrough=1 Aside=1
run msgs_h2_std frer_msgs.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 Aside=1 Standard=1
run msgs_h4_stray frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=0 Aside=1 Strays=1
run msgs_h4_stray_std frer_msgs.m SeqSpace=32 HalfSpace=16 History=4 MaxSkew=3 LiveWindow=5 Slots=1 CutThrough=0 Aside=1 Strays=1 Standard=1
run pipe_h2 frer_pipe.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 MaxRecords=4 Aside=1 LaneDepth=3
run pipe_h2_std frer_pipe.m History=2 MaxSkew=1 LiveWindow=3 Slots=1 CutThrough=1 MaxRecords=4 Aside=1 LaneDepth=3 Standard=1
run pipe_h3 frer_pipe.m History=3 MaxSkew=2 LiveWindow=4 Slots=1 CutThrough=0 MaxRecords=4 Aside=1 LaneDepth=3
echo "model: all models passed"
