"""Interface specification rules without another test, on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["apb_rules", "ring_rules", "check_rules", "intt_n_inv", "commit_rules",
         "same_cycle_writes", "bconv_record_zero", "bconv_sliced_destination",
         "ksw_unchecked_records", "event_order"]

# Tests that fail on the present RTL, with the reason
KNOWN_ISSUES = {
    "bconv_record_zero": "a BCONV table value of record 0 at its modulus, which the "
                         "specification allows, fires agt_mulred's operand assertion",
    "ksw_unchecked_records": "a value at its modulus in an unchecked KEYSWITCH table record, "
                             "which the specification allows, fires agt_mulred's operand "
                             "assertion",
}


def cases():
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[name]))
            if name in KNOWN_ISSUES else name for name in TESTS]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", cases())
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="rules_tests")
