import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("GMB_BUILD_DIR", ROOT / "build" / "unit" / "access"))

SOURCES = [
    ROOT / "rtl" / name
    for name in (
        "gmb_pkg.sv",
        "gmb_sync.sv",
        "gmb_reset_sync.sv",
        "gmb_tap.sv",
        "gmb_tdr_shift.sv",
        "gmb_tdr_reg_access.sv",
        "gmb_tdr_log.sv",
        "gmb_tck_bridge.sv",
        "gmb_regs.sv",
        "gmb_access.sv",
        "gmb_sync_chk.sv",
        "gmb_reset_sync_chk.sv",
        "gmb_tck_bridge_chk.sv",
        "gmb_regs_chk.sv",
    )
] + [HERE / "tb_access.sv"]

# clk period in ps and tck period in ns
RATIOS = {
    "clk425_tck50": (2352, 20),
    "clk10_tck50": (97000, 20),
    "clk425_tck5": (2352, 200),
}


@pytest.fixture(scope="module")
def runner():
    sim = get_runner("verilator")
    sim.build(
        sources=SOURCES,
        hdl_toplevel="tb_access",
        build_dir=BUILD,
        build_args=["--timing", "--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM"],
        timescale=("1ps", "1ps"),
        always=True,
    )
    return sim


@pytest.mark.parametrize("ratio", sorted(RATIOS))
def test_access(runner, ratio):
    clk_ps, tck_ns = RATIOS[ratio]
    results = runner.test(
        hdl_toplevel="tb_access",
        test_module="test_access",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=BUILD / f"results_{ratio}.xml",
        extra_env={"CLK_PS": str(clk_ps), "TCK_NS": str(tck_ns)},
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed at {ratio}"


def test_regs_two_requesters():
    build = BUILD / "regs"
    sim = get_runner("verilator")
    sim.build(
        sources=[SOURCES[0], SOURCES[8], ROOT / "rtl" / "gmb_regs_chk.sv", HERE / "tb_regs.sv"],
        hdl_toplevel="tb_regs",
        build_dir=build,
        build_args=["--timing", "--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM"],
        timescale=("1ps", "1ps"),
        always=True,
    )
    results = sim.test(
        hdl_toplevel="tb_regs",
        test_module="test_regs",
        test_dir=HERE,
        build_dir=build,
        results_xml=build / "results.xml",
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed"
