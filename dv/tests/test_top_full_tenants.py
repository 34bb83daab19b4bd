"""Tenants under load, reconfiguration, job overlap and fault containment on the full build."""

import os

import pytest

# The runner puts the model on the import path first
import top_runner  # noqa: I001
import tenant_tests

BUILD = "full"
LONG = os.environ.get("AGT_TENANTS") == "1"


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


def figures_of(testcase):
    figures = tenant_tests.run_test(BUILD, testcase)
    assert figures is not None, f"{testcase} wrote no figures"
    return figures


def test_reconfig_under_load(built):
    figures = figures_of("reconfig_under_load")
    drained = [commit for commit in figures["commits"] if commit["drained"]]
    assert drained, "no commit waited for a holding job"
    for commit in drained:
        assert commit["latency"] <= commit["bound"], commit
    if LONG:
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures["phases"]


def test_pending_head_of_line(built):
    figures = figures_of("pending_head_of_line")
    if LONG:
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures


def test_fault_containment(built):
    figures_of("fault_containment")


def test_kill_at_commit(built):
    figures = figures_of("kill_at_commit")
    assert figures["deltas"], "no kill was timed against a commit"


def test_job_overlap(built):
    figures = figures_of("job_overlap")
    if LONG:
        assert figures["utilization"] >= tenant_tests.OVERLAP_TARGET, figures
