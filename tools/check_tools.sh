#!/usr/bin/env bash
# ============================================================================
# check_tools.sh : commands of the flow that CI needs
# ============================================================================
set -uo pipefail

status=0
for command in poppy gatesyn; do
  if ! command -v "$command" > /dev/null; then
    echo "missing $command, which is installed with the flow and not by CI"
    status=1
  fi
done
exit $status
