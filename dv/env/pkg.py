import re
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
PKG_FILE = REPO / "rtl" / "gmb_pkg.sv"

_LOCALPARAM = re.compile(
    r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);"
)


def _number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def load_constants(path=PKG_FILE):
    constants = {}
    for name, value in _LOCALPARAM.findall(path.read_text()):
        number = _number(value)
        if number is not None:
            constants[name] = number
    return constants


CONST = load_constants()
