#!/usr/bin/env bash
# ============================================================================
# jobq_no_abort.sh : job queue bench with every job running to completion
# ============================================================================

set -euo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../../.."

# With aborts off, a candidate that never gets a frozen-table half can only
# end by the bench's cycle limit, so a stalled table load fails the run.
# With aborts on it would be aborted and pass as an aborted job.
log=$(mktemp)
trap 'rm -f "$log"' EXIT
dv/verilate.sh unit_jobq dv/unit/jobq/jobq.f tb_jobq_top dv/unit/jobq/tb_jobq.cpp \
  -- +aborts=0 +jobs=32 | tee "$log"

grep -Eq '^PASS tb_jobq: .* 0 aborted,' "$log" || {
  echo "FAIL jobq_no_abort: jobs were aborted or the bench did not pass"
  exit 1
}
