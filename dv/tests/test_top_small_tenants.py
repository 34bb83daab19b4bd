"""Tenants under load, reconfiguration, job overlap and fault containment on the small build."""

import os

import pytest

# The runner puts the model on the import path first
import top_runner  # noqa: I001
import tenant_tests

BUILD = "small"
LONG = os.environ.get("AGT_TENANTS") == "1"


built = top_runner.built_fixture(BUILD)
FIGURES = tenant_tests.Figures(BUILD)


def test_reconfig_under_load(built):
    tenant_tests.check_drained_commits(FIGURES.run("reconfig_under_load"))


WINDOW_REASON = ("while the job runs it takes its partition, a job slot and its share of "
                 "the ports, which the baseline leaves to the load contexts, and the "
                 "dispatch order only changes the wait")


def test_large_job_waiting(built):
    figures = FIGURES.run("large_job_waiting")
    assert figures["large"]["run"] > 0, figures


# The loss targets, the transform-only load and the medium job in the long form only
if LONG:
    def test_reconfig_loss():
        figures = FIGURES.earlier("reconfig_under_load")
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures["phases"]

    def test_reconfig_transforms(built):
        figures = FIGURES.run("reconfig_transforms")
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures["phases"]

    def test_reconfig_keyswitch(built):
        figures = FIGURES.run("reconfig_keyswitch")
        assert figures["commits"], figures

    def test_reconfig_keyswitch_loss():
        figures = FIGURES.earlier("reconfig_keyswitch")
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures["phases"]

    def test_medium_job_waiting(built):
        figures = FIGURES.run("medium_job_waiting")
        assert figures["large"]["run"] > 0, figures

    @pytest.mark.xfail(strict=False, reason=WINDOW_REASON)
    @pytest.mark.parametrize("testcase", ["large_job_waiting", "medium_job_waiting"])
    def test_job_waiting_window(testcase):
        figures = FIGURES.earlier(testcase)
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures


def test_pending_head_of_line(built):
    figures = FIGURES.run("pending_head_of_line")
    if LONG:
        assert figures["loss"] <= tenant_tests.LOSS_TARGET, figures


def test_fault_containment(built):
    FIGURES.run("fault_containment")


def test_kill_at_commit(built):
    figures = FIGURES.run("kill_at_commit")
    assert figures["deltas"], "no kill was timed against a commit"


def test_job_overlap(built):
    # The NTT rate target is set at N = 2^16, so the small build only reports its figure
    FIGURES.run("job_overlap")
