#!/usr/bin/env bash
# Fails when a tool that a CI step needs is missing.
status=0
for tool in poppy gatesyn verilator verilator_coverage slang eqy sby yosys make python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
