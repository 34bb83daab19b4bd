"""Kills of multi-limb transforms and stores beside KEYSWITCH write runs, on the full build."""

import top_runner

BUILD = "full"
TESTS = ["stop_kill_ntt_smallest", "stop_kill_ntt_largest", "store_behind_pass_stream",
         "read_behind_held_write"]

built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="stop_tests")
