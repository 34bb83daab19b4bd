"""KEYSWITCH jobs on the small build, on the design and on the model alone.

Set AGT_KSW_LONG=1 for the long shapes, which stay out of make test.
"""

from types import SimpleNamespace

import top_runner

import agt_env  # after top_runner, which puts the model on the path
import ksw_tests

BUILD = "small"
TESTS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced", "ksw_kill",
         "ksw_key_error", "ksw_own_key_error", "ksw_work_write_error", "ksw_ecc_error",
         "ksw_bounds_error", "ksw_late_accumulator", "ksw_beside_ntt", "ksw_kill_alu_wait",
         "ksw_kill_transform", "ksw_kill_ar_stall", "ksw_phase_overlap"]
LONG_TESTS = ["ksw_sliced_long", "ksw_sliced_late_inputs"]
PLANS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS
    PLANS += LONG_TESTS


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ksw_tests",
                                  plusargs=ksw_tests.plusargs)
test_plan_on_model = top_runner.model_test(BUILD, ksw_tests, PLANS)


class Signal:
    def __init__(self):
        self.value = 0


def test_kill_request_bound():
    """The KEYSWITCH kill bound on requests fed to the order monitor by hand."""
    errors = []
    dut = SimpleNamespace(**{f"m0_axi_{name}": Signal() for name in agt_env.PortWatch.SIGNALS})
    env = SimpleNamespace(dut=dut, build=SimpleNamespace(axi_ports=1, name=BUILD), seed=0,
                          error=errors.append)
    env.order = agt_env.AxiOrderMonitor(env)
    watch = env.order.watches[0]

    def edge(cycle, **values):
        for name, value in values.items():
            getattr(dut, f"m0_axi_{name}").value = value
        env.order._sample(watch, cycle)
        for name in values:
            getattr(dut, f"m0_axi_{name}").value = 0

    killed = 100
    operands = [(0x40000, 0x50000)]

    # Valid at the edge and accepted long after, first valid at the bound, and another
    # context's read past the bound all pass
    env.order.logging = True
    edge(98, arvalid=1, araddr=0x40000, arlen=15, arid=1)
    edge(140, arvalid=1, arready=1, araddr=0x40000, arlen=15, arid=1)
    edge(104, awvalid=1, awaddr=0x48000, awlen=15, awid=2)
    edge(130, awvalid=1, awready=1, awaddr=0x48000, awlen=15, awid=2)
    edge(150, arvalid=1, arready=1, araddr=0x90000, arlen=15, arid=3)
    assert not ksw_tests.check_kill_requests(env, "hand", operands, killed)
    assert not errors and not env.order.logging and not env.order.ar_log

    # One cycle past the bound fails before its ready, on AR and on AW, and a
    # request from the end on is left to other checks
    env.order.logging = True
    read = {"arvalid": 1, "araddr": 0x4FC00, "arlen": 15, "arid": 4}
    write = {"awvalid": 1, "awaddr": 0x40400, "awlen": 0, "awid": 5}
    edge(105, **read)
    edge(106, **read, **write)
    edge(120, **read, arready=1, **write)
    edge(200, arvalid=1, arready=1, araddr=0x40000, arlen=0, arid=6, **write)
    late = ksw_tests.check_kill_requests(env, "hand", operands, killed, end=200)
    assert [(kind, entry["presented"]) for kind, entry in late] == [("AR", 105), ("AW", 106)]
    assert len(errors) == 2 and "first valid 5 cycles" in errors[0]
