"""AXI ordering at faults and kills, and the BCONV factor check, on the full build."""

import pytest

import top_runner

BUILD = "full"
TESTS = ["read_error_drain", "kill_reads_in_flight", "kill_between_streams", "kill_in_ar_stall",
         "keyswitch_port_stall", "bconv_factor_field"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="axi_order_tests")
