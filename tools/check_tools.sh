#!/usr/bin/env bash
# fails when a tool command that the make targets call is not on PATH
set -u
status=0
for tool in gatesyn poppy; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; status=1; }
done
exit $status
