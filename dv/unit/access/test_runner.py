import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
UNIT = HERE.parent
if str(UNIT) not in sys.path:
    sys.path.insert(0, str(UNIT))
from model_cache import clear, model_current, prune  # noqa: E402
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("GMB_BUILD_DIR", ROOT / "build" / "unit" / "access"))
RTL = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
BUILD_ARGS = ["--timing", "--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM"]
# set by the test runner for coverage: line and branch points, data written into this folder
COVERAGE_DIR = os.environ.get("GMB_COVERAGE_DIR", "")
if COVERAGE_DIR:
    BUILD_ARGS.append("--coverage-line")


def coverage_plusargs(name):
    return [f"+verilator+coverage+file+{Path(COVERAGE_DIR) / f'{name}.dat'}"] if COVERAGE_DIR else []


SOURCES = [
    RTL / name
    for name in (
        "gmb_pkg.sv",
        "gmb_sync.sv",
        "gmb_reset_sync.sv",
        "gmb_tap.sv",
        "gmb_tdr_shift.sv",
        "gmb_tdr_reg_access.sv",
        "gmb_tdr_log.sv",
        "gmb_tck_bridge.sv",
        "gmb_regs_pkg.sv",
        "gmb_regs_stage.sv",
        "gmb_regs_run.sv",
        "gmb_regs_log.sv",
        "gmb_regs_safety.sv",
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


REGS_SOURCES = [RTL / name for name in (
    "gmb_pkg.sv",
    "gmb_regs_pkg.sv",
    "gmb_regs_stage.sv",
    "gmb_regs_run.sv",
    "gmb_regs_log.sv",
    "gmb_regs_safety.sv",
    "gmb_regs.sv",
    "gmb_regs_chk.sv",
)] + [HERE / "tb_regs.sv"]


def build(toplevel, sources, build_dir, parameters=None):
    sim = get_runner("verilator")
    settings = (toplevel, [str(source) for source in sources], BUILD_ARGS, parameters)
    if model_current(Path(build_dir), toplevel, settings):
        return sim
    clear(Path(build_dir))
    sim.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=BUILD_ARGS,
        parameters=parameters or {},
        timescale=("1ps", "1ps"),
        always=True,
    )
    prune(Path(build_dir), settings)
    return sim


@pytest.fixture(scope="module")
def runner():
    return build("tb_access", SOURCES, BUILD)


@pytest.mark.parametrize("ratio", sorted(RATIOS))
def test_access(runner, ratio):
    clk_ps, tck_ns = RATIOS[ratio]
    results = runner.test(
        hdl_toplevel="tb_access",
        hdl_toplevel_lang="verilog",
        test_module="test_access",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=BUILD / f"results_{ratio}.xml",
        extra_env={"CLK_PS": str(clk_ps), "TCK_NS": str(tck_ns)},
        plusargs=coverage_plusargs(f"access_{ratio}"),
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed at {ratio}"


def test_regs_two_requesters():
    sim = build("tb_regs", REGS_SOURCES, BUILD / "regs")
    results = sim.test(
        hdl_toplevel="tb_regs",
        hdl_toplevel_lang="verilog",
        test_module="test_regs",
        test_dir=HERE,
        build_dir=BUILD / "regs",
        results_xml=BUILD / "regs" / "results.xml",
        plusargs=coverage_plusargs("regs"),
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed"


def test_regs_three_controllers():
    build_dir = BUILD / "regs_ctrl3"
    sim = build("tb_regs", REGS_SOURCES, build_dir, {"NUM_CTRLS": 3, "SAFETY_BUILD": 1})
    results = sim.test(
        hdl_toplevel="tb_regs",
        hdl_toplevel_lang="verilog",
        test_module="test_regs_ctrls",
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=build_dir / "results.xml",
        plusargs=coverage_plusargs("regs_ctrl3"),
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed"


# run as a script, it only builds both benches
if __name__ == "__main__":
    build("tb_access", SOURCES, BUILD)
    build("tb_regs", REGS_SOURCES, BUILD / "regs")
