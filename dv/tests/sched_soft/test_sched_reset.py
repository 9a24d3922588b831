import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from sched_soft_env import Bench

REQUESTS = ["switch_valid", "yield_valid", "cancel_req_valid"]


def check_quiet(bench, when):
    for name in REQUESTS:
        value = getattr(bench.dut, name).value
        if not value.is_resolvable or int(value) != 0:
            bench.error(f"{name} is {value} {when}, with no context placed")


@cocotb.test(timeout_time=200_000, timeout_unit="ns")
async def test_no_request_around_reset(dut):
    """No switch, yield or cancel leaves the scheduler in reset or in the first cycles after it,
    because no context is placed then."""
    bench = Bench(dut)
    starting = cocotb.start_soon(bench.start())
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await ReadOnly()
    check_quiet(bench, "in reset")
    await starting
    await ReadOnly()
    check_quiet(bench, "in the first cycle after reset")
    for _ in range(3):
        await bench.tick()
        check_quiet(bench, f"in cycle {bench.cycle} after reset")
    await bench.run(200)
    bench.finish()
