import hashlib
import os
from importlib.metadata import version
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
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


# Once a model has linked, its generated C++, objects and precompiled headers are deleted and
# the list of files that the simulator read is kept beside the binary. A build is then skipped
# while its settings and every listed file are unchanged, because a rebuild starts from nothing.
# A skipped build leaves the runner without its sources, so each test names the language.
GENERATED = {".o", ".a", ".d", ".h", ".gch", ".cpp", ".mk"}


def signature(folder, settings):
    digest = hashlib.sha256(repr((settings, version("cocotb"))).encode())
    for name in (folder / "inputs").read_text().split():
        digest.update(Path(name).read_bytes())
    return digest.hexdigest()


def model_current(folder, binary, settings):
    try:
        return (folder / binary).is_file() and (folder / "built").read_text() == signature(folder, settings)
    except OSError:
        return False


def clear(folder):
    """Delete the generated files of the model in folder, which may be left from a build stopped
    part way."""
    (folder / "built").unlink(missing_ok=True)
    if folder.is_dir():
        for path in folder.iterdir():
            if path.is_file() and (path.suffix in GENERATED or path.name.endswith("__verFiles.dat")):
                path.unlink()


def prune(folder, settings):
    inputs = set()
    for depends in folder.glob("*__ver.d"):
        inputs.update(depends.read_text().split(" : ", 1)[1].split())
    clear(folder)
    (folder / "inputs").write_text("".join(f"{name}\n" for name in sorted(inputs)))
    (folder / "built").write_text(signature(folder, settings))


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
