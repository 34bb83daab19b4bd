"""Rebind, commit, prefetch and rate tests on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["ring_degree_switch", "mixed_set_refused", "short_job_behind_commit", "stale_prefetch",
         "ntt_rate"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS))


@pytest.mark.xfail(strict=False, reason="NTT rate target of 90% not yet shown at the top level")
def test_ntt_rate_target(built):
    top_runner.check_ntt_rate(BUILD)
