"""AXI ordering at faults and kills, and the BCONV factor check, on the small build."""

from types import SimpleNamespace

import top_runner

import agt_env  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["read_error_drain", "kill_reads_in_flight", "kill_between_streams", "kill_in_ar_stall",
         "keyswitch_port_stall", "bconv_factor_field"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="axi_order_tests")


class Signal:
    def __init__(self):
        self.value = 0


def test_monitor_rule():
    """The order monitor on handshakes fed by hand, without a simulator."""
    errors = []
    dut = SimpleNamespace(**{f"m0_axi_{name}": Signal() for name in (
        "arvalid", "arready", "araddr", "arlen", "arid", "awvalid", "awready", "awaddr", "awlen",
        "awid", "bvalid", "bready", "bid", "rvalid", "rready", "rid", "rlast")})
    env = SimpleNamespace(dut=dut, build=SimpleNamespace(axi_ports=1), error=errors.append)
    monitor = agt_env.AxiOrderMonitor(env)
    watch = monitor.watches[0]

    def edge(cycle, **values):
        for name, value in values.items():
            getattr(dut, f"m0_axi_{name}").value = value
        monitor._sample(watch, cycle)
        for name in values:
            getattr(dut, f"m0_axi_{name}").value = 0

    block, other = 0x40000, 0x80000

    # A read presented before the write of its block is not blamed, even when accepted after
    edge(1, arvalid=1, araddr=other + 0x100, arlen=0, arid=3)
    edge(2, awvalid=1, awready=1, awaddr=other, awlen=15, awid=1)
    edge(3, arvalid=1, arready=1, araddr=other + 0x100, arlen=0, arid=3)
    assert not errors
    edge(4, bvalid=1, bready=1, bid=1)

    # A read of a block whose write waits for B, over part of the burst's range
    edge(10, awvalid=1, awaddr=block, awlen=15, awid=2)
    edge(11, awvalid=1, awready=1, awaddr=block, awlen=15, awid=2)
    edge(12, arvalid=1, araddr=block + 0x3C0, arlen=0, arid=4)
    assert len(errors) == 1 and "waits for its B" in errors[0]

    # Held ARVALID is one read, and a moved address is an error of its own
    edge(13, arvalid=1, araddr=block + 0x3C0, arlen=0, arid=4)
    assert len(errors) == 1
    edge(14, arvalid=1, araddr=block, arlen=0, arid=4)
    assert len(errors) == 2 and "ARADDR moved" in errors[1]

    # Once the B is taken, the read may go
    edge(15, arvalid=1, arready=1, araddr=block + 0x3C0, arlen=0, arid=4, bvalid=1, bready=1,
         bid=2)
    edge(16, arvalid=1, arready=1, araddr=block, arlen=15, arid=5)
    assert len(errors) == 2 and monitor.violations == 1
