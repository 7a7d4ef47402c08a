import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "gmb_regs.h"
PKG = ROOT / "rtl" / "gmb_pkg.sv"

# package name to header offset, word 0 for the arrays
PAIRS = {
    "REG_ID": "GMB_ID_OFFSET",
    "REG_CONFIG": "GMB_CONFIG_OFFSET",
    "REG_RUN_CTRL": "GMB_RUN_CTRL_OFFSET",
    "REG_RUN_CFG": "GMB_RUN_CFG_OFFSET",
    "REG_RUN_RANGE": "GMB_RUN_RANGE_OFFSET",
    "REG_BUDGET": "GMB_BUDGET_OFFSET",
    "REG_RUN_SEL0": "GMB_RUN_SEL_OFFSET(0)",
    "REG_RUN_STATUS": "GMB_RUN_STATUS_OFFSET",
    "REG_RUN_CYCLES": "GMB_RUN_CYCLES_OFFSET",
    "REG_ERR": "GMB_ERR_OFFSET",
    "REG_MACRO_DONE0": "GMB_MACRO_DONE_OFFSET(0)",
    "REG_MACRO_FAIL0": "GMB_MACRO_FAIL_OFFSET(0)",
    "REG_PROG_SEL": "GMB_PROG_SEL_OFFSET",
    "REG_PROG_DATA": "GMB_PROG_DATA_OFFSET",
    "REG_LOG_SEL": "GMB_LOG_SEL_OFFSET",
    "REG_LOG_STATUS": "GMB_LOG_STATUS_OFFSET",
    "REG_LOG_POP": "GMB_LOG_POP_OFFSET",
    "REG_LOG_HEAD0": "GMB_LOG_HEAD_OFFSET(0)",
    "REG_CTRL_STATUS0": "GMB_CTRL_STATUS_OFFSET(0)",
}


def package_addresses():
    text = PKG.read_text()
    found = dict(re.findall(r"\b(REG_[A-Z_0-9]+)\s*=\s*12'h([0-9A-Fa-f]+);", text))
    return {name: int(value, 16) for name, value in found.items()}


def test_offsets_match_package(tmp_path):
    addresses = package_addresses()
    assert set(PAIRS) <= set(addresses)
    checks = "\n".join(
        f'  printf("{name} %u\\n", (unsigned){macro});' for name, macro in PAIRS.items())
    source = tmp_path / "offsets.c"
    source.write_text(
        '#include <stdio.h>\n#include "gmb_regs.h"\nint main(void)\n{\n'
        + checks + "\n  return 0;\n}\n")
    binary = tmp_path / "offsets"
    subprocess.run(
        ["gcc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
         f"-I{HEADER.parent}", str(source), "-o", str(binary)],
        check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    got = {name: int(value) for name, value in (line.split() for line in output.splitlines())}
    assert got == {name: addresses[name] for name in PAIRS}


def test_masks_match_shifts():
    text = HEADER.read_text()
    shifts = dict(re.findall(r"#define (GMB_\w+)_SHIFT\s+(\d+)u", text))
    masks = dict(re.findall(r"#define (GMB_\w+)_MASK\s+0x([0-9A-F]+)u", text))
    assert shifts
    for field, shift in shifts.items():
        mask = int(masks[field], 16)
        assert mask and (mask >> int(shift)) & 1, field
        assert mask & ((1 << int(shift)) - 1) == 0, field
        width = bin(mask).count("1")
        assert mask == ((1 << width) - 1) << int(shift), field
