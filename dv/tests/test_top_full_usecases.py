"""Use case acceptance on the full build: relinearization and rotation, fault containment.

Set AGT_KSW_LONG=1 for the fault containment tests, which stay out of make test here
like the other mid-job KEYSWITCH tests of this build.
"""

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path
import usecase_tests

BUILD = "full"
TESTS = ["uc1_relinearize", "uc1_rotate"]
LONG_TESTS = ["uc3_key_error", "uc3_kill"]
PLANS = ["uc1_relinearize", "uc1_rotate"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="usecase_tests")
test_plan_on_model = top_runner.model_test(BUILD, usecase_tests, PLANS)
