#!/usr/bin/env bash
# Tool presence check for CI
set -u
missing=0
for tool in verilator slang gatesyn poppy sby yosys; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "tools: required tool $tool not found" >&2
    missing=1
  fi
done
exit "$missing"
