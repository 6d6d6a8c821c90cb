#!/usr/bin/env bash
# Build and check every Murphi model; any error, time-out or missing tool fails.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_BUILD:-$here/../build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }
status=0
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  rumur "$model" --output "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" >"$out/$name.log" 2>&1 && grep -q "No error found" "$out/$name.log"; then
    echo "$name: $(grep -E 'states,' "$out/$name.log" | sed 's/^[[:space:]]*//')"
  else
    echo "$name: FAILED"
    tail -n 40 "$out/$name.log"
    status=1
  fi
done
exit $status
