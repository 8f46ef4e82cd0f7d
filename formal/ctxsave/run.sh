#!/bin/sh
# Prove that the save stream writes its image once and stops in time
#
# Usage: formal/ctxsave/run.sh [--fault]

exec "$(dirname "$0")/../prove.sh" ctxsave rtl/ctxsave/ceu_ctxsave_save.v 20 "$@"
