"""APB accesses on exact cycles."""

from dataclasses import dataclass

from cocotb.triggers import ClockCycles, FallingEdge

from top_env import access_phase, drive_setup


@dataclass
class Timed:
    """One APB access whose access phase falls in a harness cycle (the harness output cycle), or that many cycles
    after an origin."""
    cycle: int
    address: int
    data: int = 0
    write: bool = True
    strobe: int = 0xF


async def current_cycle(dut):
    """Harness cycle at the next falling edge."""
    await FallingEdge(dut.clk)
    return int(dut.cycle.value)


async def wait_for_cycle(dut, cycle, what):
    """Return at the falling edge inside the harness cycle given."""
    await FallingEdge(dut.clk)
    now = int(dut.cycle.value)
    assert now <= cycle, f"testbench: {what}: cycle {cycle} already passed, now {now}"

    # Skip most of the distance on rising edges, then step to the cycle
    if cycle - now > 2:
        await ClockCycles(dut.clk, cycle - now - 2)
        await FallingEdge(dut.clk)
    while int(dut.cycle.value) < cycle:
        await FallingEdge(dut.clk)
    assert int(dut.cycle.value) == cycle, f"testbench: {what}: stepped past cycle {cycle}"


async def accesses_at(dut, accesses, what, origin=0, answered=None):
    """Run accesses in order, each access phase in its own cycle, and return (pslverr, prdata) of each.

    Access cycles count from origin, a harness cycle. Accesses lie two or more cycles apart. Two cycles apart,
    the next setup phase follows the access phase directly, so psel stays high. answered, when given, is called
    with the answers so far after each access.
    """
    results = []
    selected = False
    for n, access in enumerate(accesses):
        if not selected:
            await wait_for_cycle(dut, origin + access.cycle - 1, what)
            dut.psel.value = 1
        drive_setup(dut, access.address, access.data, access.write, access.strobe, 0)

        # Drive the access phase and sample the response before its closing edge
        await FallingEdge(dut.clk)
        assert int(dut.cycle.value) == origin + access.cycle, (
            f"testbench: {what}: access phase missed cycle {access.cycle}")
        ready, data, error = await access_phase(dut)
        await FallingEdge(dut.clk)

        # End the transfer, or keep psel for a next access two cycles later
        following = accesses[n + 1].cycle if n + 1 < len(accesses) else None
        assert following is None or following >= access.cycle + 2, (
            f"testbench: {what}: accesses at {access.cycle} and {following} overlap")
        selected = following == access.cycle + 2
        dut.penable.value = 0
        if not selected:
            dut.psel.value = 0
        kind = "write" if access.write else "read"
        assert ready == 1, f"{what}: {kind} {access.address:#05x} in cycle {access.cycle}: pready low"
        assert error is not None and (access.write or data is not None), (
            f"{what}: {kind} {access.address:#05x} in cycle {access.cycle}: unknown pslverr or prdata")
        results.append((error, data))
        if answered is not None:
            answered(results)
    return results
