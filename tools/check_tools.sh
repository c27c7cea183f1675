#!/usr/bin/env bash
# Fails unless the simulator and the synthesis tool are on PATH
set -u
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    status=1
  fi
done
exit $status
