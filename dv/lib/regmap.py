"""Register map read from the shipped C header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "ck_ofdm_rx_regs.h"

_OBJECT = re.compile(r"^#define\s+(CK_\w+)\s+(.+?)\s*$")
_FUNCTION = re.compile(r"^#define\s+(CK_\w+)\(([^)]*)\)\s+(.+?)\s*$")


def _expression(text):
    return re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)


class RegisterMap:
    """Constants and address macros of the C header."""

    def __init__(self, path=HEADER):
        self.values = {}
        self.functions = {}
        for line in Path(path).read_text().splitlines():
            match = _FUNCTION.match(line)
            if match:
                name, params, body = match.groups()
                names = [param.strip() for param in params.split(",")]
                self.functions[name] = (names, _expression(body))
                continue
            match = _OBJECT.match(line)
            if match and not match.group(1).endswith("_H"):
                self.values[match.group(1)] = eval(_expression(match.group(2)), {}, dict(self.values))
        if not self.values:
            raise RuntimeError(f"no register definitions read from {path}")

    def __getattr__(self, name):
        key = "CK_" + name
        if key in self.values:
            return self.values[key]
        if key in self.functions:
            names, body = self.functions[key]
            return lambda *args: eval(body, {}, dict(zip(names, args)))
        raise AttributeError(name)

    def tap_address(self, s, h, j):
        """Register of tap j of the window for half-width h of smoothing set s."""
        return self.REG_SMOOTH_TAP(h, j) if s == 0 else self.REG_SMOOTH_SET_TAP(s, h, j)
