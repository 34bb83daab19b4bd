"""The unit bench's read-behind-write check, on AXI traffic written by hand."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from strm_env import AxiPort, Env, Knobs, Memory  # noqa: E402

X = 0x40000
OTHER = 0x80000
DESC_ID = 40


class Bus:
    """One AXI port of the bench, sampled in the order Env.sample uses."""

    def __init__(self):
        env = Env.__new__(Env)
        env.ports = 1
        env.knobs = Knobs()
        env.mem = Memory()
        env.read_delay = None
        env.ar_log = []
        env.aw_log = []
        env.b_log = []
        env.r_done_log = []
        env.ar_presented = []
        env.axi = [AxiPort(env, 0)]
        self.env = env
        self.port = env.axi[0]
        self.cycle = 0
        self.next_wid = 0

    def step(self, ar=None, ar_ready=1, aw=None, aw_ready=1, b=False):
        """One cycle with a single-beat read or write of an address on the bus.

        A write's data beat goes with its address, and b answers the oldest
        write that has its data."""
        self.cycle += 1
        port = self.port
        port.ar_ready = ar_ready
        port.aw_ready = aw_ready
        port.w_ready = 1
        port.r_burst = None
        port.sample_ar(self.cycle, int(ar is not None), DESC_ID, ar or 0, 0, 6, 1)
        if aw is not None:
            wid = self.next_wid
            port.sample_aw(self.cycle, 1, wid, aw, 0, 6, 1)
            if aw_ready:
                port.sample_w(self.cycle, 1, 0, (1 << 64) - 1, 1)
                self.next_wid += 1
        else:
            port.sample_aw(self.cycle, 0, 0, 0, 0, 0, 0)
        self.env.check_read_order()
        port.b_sel = port.b_pending[0] if b else None
        port.sample_b(self.cycle)
        if ar is not None and ar_ready:
            port.reads.clear()
            port.read_ids.clear()


def test_read_on_bus_before_the_write_is_accepted_late():
    bus = Bus()
    bus.step(ar=X, ar_ready=0)
    bus.step(ar=X, ar_ready=0, aw=X)
    bus.step(ar=X, ar_ready=0)
    bus.step(ar=X)
    bus.step(b=True)
    assert [entry[0] for entry in bus.env.ar_log] == [4]
    assert [entry[0] for entry in bus.env.b_log] == [5]


def test_read_presented_while_the_write_waits_fails():
    bus = Bus()
    bus.step(aw=X)
    bus.step()
    with pytest.raises(AssertionError, match="first presented at cycle 3"):
        bus.step(ar=X + 64, ar_ready=0)


def test_read_presented_with_the_write_address_fails():
    bus = Bus()
    with pytest.raises(AssertionError, match="first presented at cycle 1"):
        bus.step(ar=X, ar_ready=0, aw=X)


def test_read_presented_behind_a_stalled_write_address_fails():
    bus = Bus()
    bus.step(aw=X, aw_ready=0)
    with pytest.raises(AssertionError, match="waits for its B"):
        bus.step(ar=X, aw=X, aw_ready=0)


def test_read_presented_in_the_b_cycle_fails_and_after_it_passes():
    bus = Bus()
    bus.step(aw=X)
    with pytest.raises(AssertionError, match="first presented at cycle 2"):
        bus.step(ar=X, b=True)
    bus = Bus()
    bus.step(aw=X)
    bus.step(b=True)
    bus.step(ar=X)
    assert len(bus.env.ar_log) == 1


def test_read_of_another_block_passes():
    bus = Bus()
    bus.step(aw=X)
    bus.step(ar=OTHER)
    bus.step(b=True)
    assert len(bus.env.ar_log) == 1
