#!/usr/bin/env bash
# Model-check the allocation tracker protocol models with Rumur
set -euo pipefail
command -v rumur >/dev/null || { echo "model: rumur is missing (apt-get install rumur)"; exit 1; }
mkdir -p build/model
status=0
for m in model/*.m; do
  name=$(basename "$m" .m)
  echo "model[$name]: rumur"
  rumur --deadlock-detection stuck --output "build/model/$name.c" "$m"
  gcc -O2 -mcx16 -o "build/model/$name" "build/model/$name.c" -lpthread
  if timeout 300 "build/model/$name" > "build/model/$name.log" 2>&1 \
     && grep -q "No error found" "build/model/$name.log"; then
    echo "model[$name]: $(grep -m1 'states,' "build/model/$name.log" | xargs), no error"
  else
    echo "model[$name]: FAILED or did not finish in 300 s, see build/model/$name.log"
    status=1
  fi
done
exit $status
