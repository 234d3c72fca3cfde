#!/usr/bin/env bash
# Fails when a tool that the flow calls is not installed.
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
