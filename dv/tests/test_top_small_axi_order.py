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
    dut = SimpleNamespace(**{f"m0_axi_{name}": Signal() for name in agt_env.PortWatch.SIGNALS})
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
    read = {"arvalid": 1, "araddr": other + 0x100, "arlen": 0, "arid": 3}
    edge(1, **read)
    edge(2, **read, awvalid=1, awready=1, awaddr=other, awlen=15, awid=1)
    edge(3, **read, arready=1)
    assert not errors
    edge(4, bvalid=1, bready=1, bid=1)

    # A read of a block whose write waits for B, over part of the burst's range
    write = {"awvalid": 1, "awaddr": block, "awlen": 15, "awid": 2}
    edge(10, **write)
    edge(11, **write, awready=1)
    read = {"arvalid": 1, "araddr": block + 0x3C0, "arlen": 0, "arid": 4}
    edge(12, **read)
    assert len(errors) == 1 and "waits for its B" in errors[0]

    # Held ARVALID is one read, and a moved address is an error of its own
    edge(13, **read)
    assert len(errors) == 1
    read["araddr"] = block
    edge(14, **read)
    assert len(errors) == 2 and "cycle 14 port 0 AR: payload changed" in errors[1]
    assert "araddr expected 0x403c0 seen 0x40000" in errors[1]

    # Once the B is taken, the read may go
    edge(15, **read, arready=1, bvalid=1, bready=1, bid=2)
    edge(16, arvalid=1, arready=1, araddr=block, arlen=15, arid=5)
    assert len(errors) == 2 and monitor.violations == 1

    # A valid withdrawn with its payload unchanged, on AR, AW and W
    read = {"araddr": other, "arlen": 15, "arid": 6}
    edge(20, arvalid=1, **read)
    edge(21, **read)
    assert len(errors) == 3 and "cycle 21 port 0 AR: ARVALID fell before ARREADY" in errors[2]
    write = {"awaddr": other + 0x400, "awlen": 15, "awid": 7}
    beat = {"wdata": 5, "wstrb": agt_env.FULL_STRB, "wlast": 0}
    edge(22, awvalid=1, **write, wvalid=1, **beat)
    edge(23, **write, wvalid=1, **beat)
    assert len(errors) == 4 and "cycle 23 port 0 AW: AWVALID fell" in errors[3]
    edge(24, **beat)
    assert len(errors) == 5 and "cycle 24 port 0 W: WVALID fell" in errors[4]

    # A withdrawn AW leaves no write for reads to wait on
    edge(25, arvalid=1, arready=1, araddr=other + 0x400, arlen=15, arid=8)
    assert len(errors) == 5 and monitor.violations == 1

    # Every payload field is held while its valid waits, and valid may fall after ready
    cycle = 30
    for channel, fields in (("ar", agt_env.ADDRESS_FIELDS), ("aw", agt_env.ADDRESS_FIELDS),
                            ("w", agt_env.DATA_FIELDS)):
        for field in fields:
            count = len(errors)
            valid = {f"{channel}valid": 1}
            edge(cycle, **valid)
            edge(cycle + 1, **valid, **{f"{channel}{field}": 1})
            assert len(errors) == count + 1, errors[count:]
            assert f"cycle {cycle + 1} port 0 {channel.upper()}: payload changed" in errors[-1]
            assert f"{channel}{field} expected 0x0 seen 0x1" in errors[-1]
            edge(cycle + 2, **valid, **{f"{channel}ready": 1, f"{channel}{field}": 1})
            edge(cycle + 3)
            assert len(errors) == count + 1, errors[count:]
            cycle += 4

    # R and B ready may fall without a handshake
    count = len(errors)
    edge(cycle, rvalid=1, rready=1, rid=5, rlast=0, bvalid=1, bready=0)
    edge(cycle + 1, rvalid=1, bvalid=1)
    assert len(errors) == count and monitor.violations == 1
