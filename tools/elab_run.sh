#!/usr/bin/env bash
# ============================================================================
# elab_run.sh : synthesis read of one build for latches, loops and drivers
# ============================================================================
# usage: elab_run.sh FILELIST TOP
set -euo pipefail

exec gatesyn lint --top "$2" --rules chip --no-latches --check-all -F "$1"
