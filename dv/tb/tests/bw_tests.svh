// ============================================================================
// bw_tests.svh : bandwidth regulation test files
// ============================================================================

`include "tests/bw_common.svh"
`include "tests/bw_rate.svh"
`include "tests/bw_isolation.svh"
`include "tests/bw_review.svh"
`include "tests/bw_change.svh"
`include "tests/bw_mshr_stash.svh"
