"""Register map read from include/pxt_regs.h"""

import os
import re
from pathlib import Path

REPO_ROOT = Path(os.environ.get("PXT_ROOT", Path(__file__).resolve().parents[3]))
HEADER = REPO_ROOT / "include" / "pxt_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+PXT_(\w+)(\(([\w\s,]+)\))?\s+(.+?)\s*(/\*.*)?$")
_UNSIGNED = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b")


class RegisterMap:
    """Every PXT_ macro of the header as an attribute without its prefix.

    Function-like macros (GATE(n), TMPL(s, r, c)) become callables."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.names = {}
        text = self.path.read_text()
        for line in text.splitlines():
            match = _DEFINE.match(line)
            if not match:
                continue
            name, _, argument, body, _ = match.groups()
            if name == "REGS_H":
                continue
            expression = _UNSIGNED.sub(r"\1", body)
            for known in sorted(self.names, key=len, reverse=True):
                expression = re.sub(rf"\bPXT_{known}\b", f"self.names['{known}']", expression)
            if argument:
                value = eval(f"lambda {argument}: {expression}", {"self": self})
            else:
                value = eval(expression, {"self": self})
            self.names[name] = value

    def __getattr__(self, name):
        try:
            return self.__dict__["names"][name]
        except KeyError as error:
            raise AttributeError(f"PXT_{name} not in {HEADER.name}") from error

    def counters(self):
        """Counter names and addresses in address order."""
        return sorted(
            ((name, value) for name, value in self.names.items() if name.startswith("CNT_")),
            key=lambda item: item[1],
        )

    def field(self, value, mask):
        shift = (mask & -mask).bit_length() - 1
        return (value & mask) >> shift


REGS = RegisterMap()
