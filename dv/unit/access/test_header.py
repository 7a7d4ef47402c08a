import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "gmb_regs.h"
PKG = ROOT / "rtl" / "gmb_pkg.sv"
SPEC = ROOT / "doc" / "interface.rst"

# package name to header offset, word 0 for the arrays
PAIRS = {
    "REG_ID": "GMB_ID_OFFSET",
    "REG_CONFIG": "GMB_CONFIG_OFFSET",
    "REG_VERSION": "GMB_VERSION_OFFSET",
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
    "REG_REPAIR_SEL": "GMB_REPAIR_SEL_OFFSET",
    "REG_REPAIR_STATUS": "GMB_REPAIR_STATUS_OFFSET",
    "REG_REPAIR_ROWS": "GMB_REPAIR_ROWS_OFFSET",
    "REG_REPAIR_COLS": "GMB_REPAIR_COLS_OFFSET",
    "REG_UNREPAIRABLE0": "GMB_UNREPAIRABLE_OFFSET(0)",
    "REG_FUSE_CMD": "GMB_FUSE_CMD_OFFSET",
    "REG_FUSE_STATUS": "GMB_FUSE_STATUS_OFFSET",
    "REG_FUSE_COUNT": "GMB_FUSE_COUNT_OFFSET",
    "REG_ECC_SEL": "GMB_ECC_SEL_OFFSET",
    "REG_ECC_CLEAR": "GMB_ECC_CLEAR_OFFSET",
    "REG_ECC_COUNT": "GMB_ECC_COUNT_OFFSET",
    "REG_ECC_EVENT": "GMB_ECC_EVENT_OFFSET",
    "REG_ECC_ADDR": "GMB_ECC_ADDR_OFFSET",
    "REG_SAFETY_STATUS": "GMB_SAFETY_STATUS_OFFSET",
    "REG_SAFETY_CLEAR": "GMB_SAFETY_CLEAR_OFFSET",
    "REG_FAULT_SEL": "GMB_FAULT_SEL_OFFSET",
    "REG_FAULT_INFO": "GMB_FAULT_INFO_OFFSET",
    "REG_FAULT_WHERE": "GMB_FAULT_WHERE_OFFSET",
    "REG_ONLINE_CTRL": "GMB_ONLINE_CTRL_OFFSET",
    "REG_ONLINE_WORDS": "GMB_ONLINE_WORDS_OFFSET",
    "REG_ONLINE_INTERVAL": "GMB_ONLINE_INTERVAL_OFFSET",
    "REG_ONLINE_TIMEOUT": "GMB_ONLINE_TIMEOUT_OFFSET",
    "REG_ONLINE_MACRO0": "GMB_ONLINE_MACRO_OFFSET(0)",
    "REG_ONLINE_SEL": "GMB_ONLINE_SEL_OFFSET",
    "REG_ONLINE_COUNT": "GMB_ONLINE_COUNT_OFFSET",
    "REG_ONLINE_STATUS": "GMB_ONLINE_STATUS_OFFSET",
}

FIELD_RE = re.compile(r"\[(\d+)(?::(\d+))?\] ``([A-Za-z][A-Za-z0-9_]*)``")


def table_rows(section):
    """Cells of every row of the list tables in one section of the specification."""
    text = SPEC.read_text()
    start = text.index(f"\n{section}\n{'-' * len(section)}\n")
    end = text.index("\n-----", start + len(section) + 2)
    rows, cells = [], None
    for line in text[start:end].splitlines():
        if line.startswith("   * - "):
            cells = [line[7:].strip()]
            rows.append(cells)
        elif cells is not None and line.startswith("     - "):
            cells.append(line[7:].strip())
        elif cells is not None and line.startswith("       ") and line.strip():
            cells[-1] += " " + line.strip()
        elif not line.strip() or not line.startswith(" "):
            cells = None
    return rows


def spec_registers():
    """(header base name, first address, count, fields) of every register of the table."""
    registers = []
    for cells in table_rows("Registers"):
        if len(cells) != 5 or not cells[0].startswith("0x"):
            continue
        addresses = [int(v, 16) for v in re.findall(r"0x[0-9A-Fa-f]+", cells[0])]
        name = re.findall(r"``(\w+)``", cells[1])[0]
        count = (addresses[-1] - addresses[0]) // 4 + 1
        base = name.rstrip("0123456789") if count > 1 else name
        fields = [(f.group(3), int(f.group(1)), int(f.group(2) or f.group(1)))
                  for f in FIELD_RE.finditer(cells[4]) if f.group(3).isupper()]
        registers.append((base, addresses[0], count, fields))
    return registers


def spec_head_fields():
    """(word, field, msb, lsb) of the LOG_HEAD words the specification lists."""
    fields = []
    for cells in table_rows("Registers"):
        if len(cells) == 2 and cells[0].startswith("``LOG_HEAD"):
            word = re.findall(r"``(\w+)``", cells[0])[0]
            fields += [(word, f.group(3).upper(), int(f.group(1)), int(f.group(2) or f.group(1)))
                       for f in FIELD_RE.finditer(cells[1])]
    return fields


def header_values(tmp_path, names):
    """Values of C expressions of the header, compiled with strict warnings."""
    checks = "\n".join(
        f'  printf("%s %lu\\n", "{key}", (unsigned long)({expr}));' for key, expr in names.items())
    source = tmp_path / "values.c"
    source.write_text(
        '#include <stdio.h>\n#include "gmb_regs.h"\nint main(void)\n{\n'
        + checks + "\n  return 0;\n}\n")
    binary = tmp_path / "values"
    subprocess.run(
        ["gcc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
         f"-I{HEADER.parent}", str(source), "-o", str(binary)],
        check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {key: int(value) for key, value in (line.split() for line in output.splitlines())}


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


def test_every_register_of_the_specification(tmp_path):
    registers = spec_registers()
    assert len(registers) >= 40
    names, expected = {}, {}
    for base, address, count, _ in registers:
        if count == 1:
            names[base] = f"GMB_{base}_OFFSET"
            expected[base] = address
        else:
            for index in (0, count - 1):
                key = f"{base}{index}"
                names[key] = f"GMB_{base}_OFFSET({index})"
                expected[key] = address + 4 * index
    assert header_values(tmp_path, names) == expected


def test_every_field_of_the_specification(tmp_path):
    names, expected = {}, {}
    for base, _, _, fields in spec_registers():
        for field, msb, lsb in fields:
            key = f"{base}.{field}"
            names[key] = f"GMB_{base}_{field}_MASK"
            expected[key] = ((1 << (msb - lsb + 1)) - 1) << lsb
    for word, field, msb, lsb in spec_head_fields():
        key = f"{word}.{field}"
        names[key] = f"GMB_{word}_{field}_MASK"
        expected[key] = ((1 << (msb - lsb + 1)) - 1) << lsb
    assert len(names) >= 70
    assert header_values(tmp_path, names) == expected


def test_algo_codes_match_package(tmp_path):
    codes = dict(re.findall(r"\bALGO_(\w+)\s*=\s*2'd(\d)", PKG.read_text()))
    assert set(codes) == {"MARCH_CM", "MARCH_X", "PROG", "MARCH_CM_2P"}
    got = header_values(tmp_path, {name: f"GMB_ALGO_{name}" for name in codes})
    assert got == {name: int(code) for name, code in codes.items()}


def test_concurrent_read_fields(tmp_path):
    # bit 2k+20 polarity and 2k+21 enable of the element word, arg bit CREAD_LSB + 2k
    cread_lsb = int(re.search(r"CREAD_LSB\s*=\s*(\d+);", PKG.read_text()).group(1))
    arg_lsb = 8
    names, expected = {}, {}
    for k in range(6):
        names[f"invert{k}"] = f"GMB_ELEM_CREAD_INVERT({k})"
        names[f"enable{k}"] = f"GMB_ELEM_CREAD_ENABLE({k})"
        expected[f"invert{k}"] = 1 << (2 * k + 20)
        expected[f"enable{k}"] = 1 << (2 * k + 21)
        assert arg_lsb + cread_lsb + 2 * k == 2 * k + 20
    assert header_values(tmp_path, names) == expected


def test_two_port_element_words(tmp_path):
    # the element words of the two-port March C- as the specification gives them
    def word(direction, invert_ops, cread_invert):
        return (f"(GMB_DIR_{direction} << GMB_ELEM_DIR_SHIFT) | (2u << GMB_ELEM_OP_COUNT_SHIFT)"
                f" | GMB_ELEM_OP_WRITE(1) | GMB_ELEM_OP_INVERT({invert_ops})"
                f" | GMB_ELEM_CREAD_ENABLE(1)"
                + (" | GMB_ELEM_CREAD_INVERT(1)" if cread_invert else ""))
    names = {
        "up_r0_w1": word("UP", 1, False),
        "up_r1_w0": word("UP", 0, True),
        "down_r0_w1": word("DOWN", 1, False),
        "down_r1_w0": word("DOWN", 0, True),
    }
    assert header_values(tmp_path, names) == {
        "up_r0_w1": 0x00800C40,
        "up_r1_w0": 0x00C00940,
        "down_r0_w1": 0x00800C41,
        "down_r1_w0": 0x00C00941,
    }


def test_ecc_codes_match_package(tmp_path):
    text = PKG.read_text()
    modes = dict(re.findall(r"\bECC_(RAW|THROUGH|INJECT1|INJECT2)\s*=\s*2'd(\d)", text))
    classes = dict(re.findall(r"\bCLASS_(NONE|CORRECTED|UNCORRECTABLE)\s*=\s*2'd(\d)", text))
    causes = dict(re.findall(r"\bCAUSE_(POWERUP|ONLINE|ECC)\s*=\s*2'd(\d)", text))
    assert len(modes) == 4 and len(classes) == 3 and len(causes) == 3
    names = {f"mode_{name}": f"GMB_ECC_MODE_{name}" for name in modes}
    names.update({f"class_{name}": f"GMB_ECC_CLASS_{name}" for name in classes})
    names.update({f"cause_{name}": f"GMB_FAULT_CAUSE_{name}" for name in causes})
    expected = {f"mode_{name}": int(code) for name, code in modes.items()}
    expected.update({f"class_{name}": int(code) for name, code in classes.items()})
    expected.update({f"cause_{name}": int(code) for name, code in causes.items()})
    assert header_values(tmp_path, names) == expected
