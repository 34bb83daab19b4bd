"""Review cases of the KEYSWITCH overlap rules and ModDown form on the small build."""

import os

import pytest

import top_runner

import ksw_rules_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_rules_single_digit", "ksw_rules_digits", "ksw_rules_source_error",
         "ksw_rules_own_key_error", "ksw_rules_finish_write_error", "ksw_rules_kill_moddown",
         "ksw_rules_kill_in_place", "ksw_rules_late_write_error", "ksw_rules_group_kill"]
# Digit and ModDown slices need N = 2^14 in the small build, so that case is a long form
if os.environ.get("AGT_KSW_LONG") == "1":
    TESTS.append("ksw_rules_sliced")


built = top_runner.built_fixture(BUILD)


KNOWN = {}


def cases():
    return [pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN[name]))
            if name in KNOWN else name for name in top_runner.cases(BUILD, TESTS)]


test_top = top_runner.design_test(BUILD, cases(), module="ksw_rules_review_tests")
test_plan_on_model = top_runner.model_test(BUILD, ksw_rules_review_tests,
                                           sorted(ksw_rules_review_tests.PLANS))
