#!/usr/bin/env bash
# Mutant M164 (sel_killing_q reset to one in agt_csr_ctx) against the original
exec bash "$(dirname "$0")/run_csr_sel.sh" m164 sel_killing_q
