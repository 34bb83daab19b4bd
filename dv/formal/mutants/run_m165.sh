#!/usr/bin/env bash
# Mutant M165 (sel_busy_q reset to one in agt_csr_ctx) against the original
exec bash "$(dirname "$0")/run_csr_sel.sh" m165 sel_busy_q
