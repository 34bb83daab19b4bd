#!/usr/bin/env bash
# Mutant M166 (sel_faulted_q reset to one in agt_csr_ctx) against the original
exec bash "$(dirname "$0")/run_csr_sel.sh" m166 sel_faulted_q
