#!/usr/bin/env bash
# Fails when a tool that a CI step needs is missing.
status=0
for tool in poppy gatesyn verilator verilator_coverage verible-verilog-format slang eqy sby yosys \
  yosys-abc yosys-smtbmc yices-smt2 make g++ python3 timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
