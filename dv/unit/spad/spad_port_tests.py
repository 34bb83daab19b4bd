"""cocotb tests of the round-robin order of the agt_spad vector ports."""

import cocotb

from spad_tests import fill, setup


def check_turns(name, clients):
    """Every client is granted once in every run of len(clients) grants while all request."""
    count = len(clients)
    grants = {c: [a.handshake for a in accesses] for c, accesses in enumerate(clients)}

    # Every client requests until its own last grant
    all_requesting = min(max(cycles) for cycles in grants.values())
    order = sorted((cycle, c) for c, cycles in grants.items() for cycle in cycles if cycle <= all_requesting)

    for start in range(len(order) - count + 1):
        window = [c for _, c in order[start : start + count]]
        assert sorted(window) == list(range(count)), (
            f"{name}: grants {window} from cycle {order[start][0]}, expected every client once"
        )


@cocotb.test()
async def ports_round_robin(dut):
    bench = await setup(dut, 506, 5_000)
    await fill(bench)
    g = bench.g

    # Every client holds its request for many cycles
    reads = [[bench.random_access(False) for _ in range(24 * g.rd_clients)] for _ in bench.readers]
    writes = [[bench.random_access(True) for _ in range(24 * g.wr_clients)] for _ in bench.writers]
    for driver, accesses in zip(bench.readers + bench.writers, reads + writes):
        driver.rate = 1.0
        driver.queue.extend(accesses)
    await bench.run_until_idle()

    check_turns("read port", reads)
    check_turns("write port", writes)
    bench.check_backdoor(50)
