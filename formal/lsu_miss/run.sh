#!/bin/sh
# Prove exclusive ownership in the miss table
#
# Usage: formal/lsu_miss/run.sh [--fault]

exec "$(dirname "$0")/../prove.sh" lsu_miss rtl/lsu/ceu_lsu_miss.v 8 "$@"
