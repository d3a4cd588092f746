#!/usr/bin/env bash
# ============================================================================
# check_tools.sh : fail when a vendor tool of the flow is missing
# ============================================================================
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
