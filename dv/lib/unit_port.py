"""Stimulus players of the unit testbenches."""

from pathlib import Path

from cocotb.triggers import RisingEdge, Timer


async def run_player(dut, start_name="start", done_name="done"):
    """Start one stimulus player and wait until it has written its results."""
    start = getattr(dut, start_name)
    done = getattr(dut, done_name)
    start.value = 0
    await Timer(4, unit="ns")
    start.value = 1

    # Check that the player took the start
    for _ in range(10):
        await RisingEdge(dut.clk)
        if int(done.value) == 0:
            break
    assert int(done.value) == 0, f"{start_name}: the stimulus player did not start"

    # Wait for the results without a callback every cycle
    if int(done.value) != 1:
        await RisingEdge(done)
    await Timer(4, unit="ns")


async def play_words(dut, directory, port, name, lines):
    """Play hex words through the player PORT and return the result lines of the run NAME."""
    directory = Path(directory)
    (directory / f"{port}.in").write_text("".join(f"{line}\n" for line in lines))
    dut._log.info("%s: %d cycles", name, len(lines))
    await run_player(dut)
    out = (directory / f"{port}.out").read_text().split()

    # Keep each run's results beside the player's files
    (directory / f"{port}_{name.replace(' ', '_')}.out").write_text("".join(f"{line}\n" for line in out))
    return out
