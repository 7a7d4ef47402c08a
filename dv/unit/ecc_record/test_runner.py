import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
UNIT = HERE.parent
if str(UNIT) not in sys.path:
    sys.path.insert(0, str(UNIT))
from model_cache import clear, model_current, prune  # noqa: E402
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("GMB_BUILD_DIR", ROOT / "build" / "unit" / "ecc_record"))
RTL = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
BUILD_ARGS = ["--timing", "--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM"]
# set by the test runner for coverage: line and branch points, data written into this folder
COVERAGE_DIR = os.environ.get("GMB_COVERAGE_DIR", "")
if COVERAGE_DIR:
    BUILD_ARGS.append("--coverage-line")

# toplevel, its sources and its test module
BENCHES = {
    "tb_ecc_record": (["gmb_pkg.sv", "gmb_ecc_record.sv", "gmb_ecc_record_chk.sv"],
                      "test_ecc_record"),
    "tb_fault_report": (["gmb_pkg.sv", "gmb_fault_report.sv", "gmb_fault_report_chk.sv"],
                        "test_fault_report"),
}


def build(toplevel):
    names, _ = BENCHES[toplevel]
    sources = [RTL / name for name in names] + [HERE / f"{toplevel}.sv"]
    settings = (toplevel, [str(source) for source in sources], BUILD_ARGS)
    sim = get_runner("verilator")
    if model_current(BUILD / toplevel, toplevel, settings):
        return sim
    clear(BUILD / toplevel)
    sim.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=BUILD / toplevel,
        build_args=BUILD_ARGS,
        timescale=("1ps", "1ps"),
        always=True,
    )
    prune(BUILD / toplevel, settings)
    return sim


def run(toplevel):
    sim = build(toplevel)
    _, module = BENCHES[toplevel]
    plusargs = ([f"+verilator+coverage+file+{Path(COVERAGE_DIR) / f'{toplevel}.dat'}"]
                if COVERAGE_DIR else [])
    results = sim.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_dir=HERE,
        build_dir=BUILD / toplevel,
        results_xml=BUILD / toplevel / "results.xml",
        plusargs=plusargs,
    )
    total, failed = get_results(results)
    assert total > 0
    assert failed == 0, f"{failed} of {total} tests failed"


def test_ecc_record():
    run("tb_ecc_record")


def test_fault_report():
    run("tb_fault_report")


# run as a script, it only builds the benches
if __name__ == "__main__":
    for name in BENCHES:
        build(name)
