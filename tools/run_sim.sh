#!/usr/bin/env bash
# ==============================================================================
# run_sim.sh : one Poppy simulation run, from the repository root
# ==============================================================================

set -euo pipefail

top=""
seed=""
lists=()
random_init=()
elaborate=""
while getopts "t:s:l:r:e" option; do
  case "$option" in
    t) top="$OPTARG" ;;
    s) seed="$OPTARG" ;;
    l) lists+=(-f "$OPTARG") ;;
    # Every instance of the module starts from random register values
    r) random_init+=(--two-state-module "$OPTARG") ;;
    # Elaboration alone, the build check of a mutant
    e) elaborate=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [[ -z "$top" || ${#lists[@]} -eq 0 || ( -z "$seed" && -z "$elaborate" ) ]]; then
  echo "run_sim.sh: -t, -l and either -s or -e are required" >&2
  exit 2
fi
if ! command -v poppy > /dev/null; then
  echo "run_sim.sh: poppy not found on PATH" >&2
  exit 127
fi

if [[ -n "$elaborate" ]]; then
  exec poppy elab "${lists[@]}" --top "$top" --timescale 1ns/1ps
fi

options=(--top "$top" --seed "$seed" --timescale 1ns/1ps --threads "${SIM_THREADS:-1}")
if [[ ${#random_init[@]} -gt 0 ]]; then
  options+=("--two-state=random:$seed" "${random_init[@]}")
fi

exec poppy sim "${lists[@]}" "${options[@]}" "$@"
