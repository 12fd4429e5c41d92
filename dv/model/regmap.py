"""Register map taken from the C header that software uses."""

import os
import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "bll_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+(BLL_\w+)\s+(.+?)\s*(/\*.*)?$")
_NUMBER = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]*\b")
_ALLOWED = re.compile(r"^[0-9A-Fa-fxX\s()<>|&~+\-*]+$")


def parse_header(path=None):
    """Every #define BLL_* with an integer value, by name."""
    path = Path(path or os.environ.get("BLL_REGS_HEADER", HEADER))
    values = {}
    for line in path.read_text().splitlines():
        match = _DEFINE.match(line)
        if not match:
            continue
        name, text = match.group(1), match.group(2)
        expression = _NUMBER.sub(lambda m: m.group(1), text)
        if not _ALLOWED.match(expression):
            continue
        values[name] = int(eval(expression, {"__builtins__": {}}))
    return values


class RegisterMap:
    """Names of sw/bll_regs.h without the BLL_ prefix, plus address helpers.

    A name the header lacks raises AttributeError, so a test that needs it fails.
    """

    def __init__(self, path=None):
        self.values = parse_header(path)

    def __getattr__(self, name):
        values = self.__dict__.get("values", {})
        key = "BLL_" + name
        if key in values:
            return values[key]
        raise AttributeError(f"register header has no {key}")

    def part_cfg(self, partid, field, active=False):
        base = self.PART_ACTIVE_BASE if active else self.PART_CFG_BASE
        return base + partid * self.PART_STRIDE + getattr(self, "PART_" + field)

    def counter(self, slice_index, partid, counter):
        number = getattr(self, "CNT_" + counter)
        return (self.SLICE_BASE + slice_index * self.SLICE_STRIDE
                + partid * self.SLICE_CNT_PART_STRIDE + number * self.SLICE_CNT_STRIDE)

    def slice_status(self, slice_index):
        return self.SLICE_BASE + slice_index * self.SLICE_STRIDE + self.SLICE_STATUS

    def umon_bind(self, monitor, active=False):
        base = self.UMON_BIND_ACTIVE_BASE if active else self.UMON_BIND_BASE
        return base + monitor * self.UMON_STRIDE
