"""AXI ordering at faults and kills, and the BCONV factor check, on the full build."""

import top_runner

BUILD = "full"
TESTS = ["read_error_drain", "kill_reads_in_flight", "kill_between_streams", "kill_in_ar_stall",
         "keyswitch_port_stall", "bconv_factor_field"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="axi_order_tests")
