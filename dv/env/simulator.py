import functools

import cocotb
import pytest


def two_state():
    return cocotb.SIM_NAME.lower().startswith("verilator")


def four_state_only(reason):
    """Skips the test on a two-state simulator and logs why."""

    def wrap(test):
        @functools.wraps(test)
        async def run(dut, *args, **kwargs):
            if two_state():
                pytest.skip(f"needs X, {reason}")
            return await test(dut, *args, **kwargs)

        return run

    return wrap
