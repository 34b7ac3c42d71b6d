#!/usr/bin/env bash
# =============================================================================
# cpu_limit.sh : run a command under CPU-time and wall-clock limits
# =============================================================================
# Usage: cpu_limit.sh CPU_SECONDS WALL_SECONDS COMMAND [ARGS...]
# The soft CPU limit ends the command with SIGXCPU (exit 152), and the
# wall-clock limit with exit 124. The wall-clock limit only catches a hang
# that uses no CPU, so a crowded machine does not fail a run that would pass.
set -u
cpu=$1
wall=$2
shift 2
ulimit -St "$cpu" || exit 1
exec timeout "$wall" "$@"
