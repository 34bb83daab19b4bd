"""Test session rules shared by every testbench."""

import pytest


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    # A check that cannot run fails, so a skip is reported as a failure.
    # Expected failures are not skips and keep their own outcome.
    outcome = yield
    report = outcome.get_result()
    if report.skipped and not hasattr(report, "wasxfail"):
        reason = report.longrepr
        if isinstance(reason, tuple):
            reason = reason[2]
        report.outcome = "failed"
        report.longrepr = f"a skipped test fails: {reason}"
