"""Constants of the include files, read from rtl/include so that the testbench and the RTL share one source."""

import re
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include"

_LINE = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d+)?'([hdbHDB])([0-9a-fA-F_xzXZ]+)$")
_NAME = re.compile(r"[A-Za-z_]\w*")
_ARITHMETIC = re.compile(r"^[\d\s+\-*()]+$")


def _value(text, known):
    text = text.strip()
    sized = _SIZED.match(text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    if text.replace("_", "").isdigit():
        return int(text.replace("_", ""))
    if text in known:
        return known[text]
    # sums and products of earlier constants, as the field budget checks use
    expression = _NAME.sub(lambda match: str(known[match.group(0)]) if match.group(0) in known else "?", text)
    if _ARITHMETIC.match(expression):
        return eval(expression, {"__builtins__": {}})
    raise ValueError(f"cannot read localparam value {text!r}")


def read_includes(folder=INCLUDE):
    values = {}
    for path in sorted(folder.glob("*.vh")):
        for line in path.read_text().splitlines():
            match = _LINE.match(line.split("//", 1)[0])
            if match:
                values[match.group(1)] = _value(match.group(2), values)
    return values


OM = read_includes()

# module attributes, so that per-cycle code reads them without a call of __getattr__
globals().update({name: number for name, number in OM.items() if name not in globals()})


def __getattr__(name):
    try:
        return OM[name]
    except KeyError:
        raise AttributeError(name) from None
