#!/bin/sh
# Prove the per-line write order of the write table
#
# Usage: formal/lsu_wtab/run.sh [--fault]

exec "$(dirname "$0")/../prove.sh" lsu_wtab rtl/lsu/ceu_lsu_wtab.v 12 "$@"
