#!/bin/sh
# Prove that the return unit loses and duplicates nothing
#
# Usage: formal/lsu_ret/run.sh [--fault]

exec "$(dirname "$0")/../prove.sh" lsu_ret rtl/lsu/ceu_lsu_ret.v 12 "$@"
