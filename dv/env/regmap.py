# Register map from the interface pages

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PAGES = ROOT / "doc" / "interface"
PACKAGE = ROOT / "rtl" / "common" / "gep_pkg.sv"

UNITS = {"host": 0, "rs": 1, "mac": 2, "dsq": 3, "dss": 4, "mpcp": 5, "dba": 6,
         "usched": 7, "usmon": 8, "usq": 9, "ogate": 10, "orpt": 11, "crypt": 12}

RULE = re.compile(r"^=+(\s+=+)+\s*$")
ROW = re.compile(r"^\s*(0x[0-9A-Fa-f_]+)\s+([A-Z][A-Z0-9_]+)\b")
LIST_HEAD = re.compile(r"^\s*\* - (\S+)\s*$")
LIST_CELL = re.compile(r"^\s*- ([A-Z][A-Z0-9_]+)\s*$")


class MissingRegister(LookupError):
    pass


class RegisterMap:
    """Register addresses read from the offset or word column of each unit page."""

    def __init__(self, pages=PAGES):
        self.by_unit = {}
        self.by_name = {}
        for page in sorted(Path(pages).glob("*.rst")):
            unit = UNITS.get(page.stem)
            if unit is not None:
                self._read_page(unit, page.read_text())

    def _add(self, unit, offset, name):
        address = (unit << 12) | offset
        self.by_unit.setdefault(unit, {})[name] = address
        self.by_name.setdefault(name, []).append(address)

    def _read_page(self, unit, text):
        lines = text.splitlines()
        scale = None
        for index, line in enumerate(lines):
            # Read list tables
            head = LIST_HEAD.match(line)
            if head:
                first = head.group(1).lower()
                if first in ("offset", "word"):
                    scale = 4 if first == "word" else 1
                elif first.startswith("0x") and scale and index + 1 < len(lines):
                    cell = LIST_CELL.match(lines[index + 1])
                    if cell:
                        self._add(unit, int(first, 16) * scale, cell.group(1))
                elif not first.startswith("0x"):
                    scale = None
                continue

            # Read simple tables
            if RULE.match(line):
                header = lines[index + 1].split() if index + 1 < len(lines) else []
                if header and header[0].lower() in ("offset", "word"):
                    scale = 4 if header[0].lower() == "word" else 1
                elif header and not ROW.match(lines[index + 1]):
                    scale = None
                continue
            match = ROW.match(line)
            if scale and match:
                self._add(unit, int(match.group(1).replace("_", ""), 16) * scale, match.group(2))

    def address(self, name, unit=None):
        if unit is not None:
            unit = UNITS.get(unit, unit)
            try:
                return self.by_unit[unit][name]
            except KeyError:
                raise MissingRegister(f"register {name} of unit {unit} is not in the "
                                      "interface specification") from None
        found = self.by_name.get(name, [])
        if len(found) != 1:
            raise MissingRegister(f"register {name} is not documented once in the interface "
                                  f"specification (found {len(found)})")
        return found[0]


def counter_ids(package=PACKAGE):
    """Counter ids of gep_cnt_e, read from the shared package."""
    text = Path(package).read_text()
    body = re.search(r"typedef enum logic \[\d+:0\] \{(.*?)\} gep_cnt_e;", text, re.S).group(1)
    return {name: int(value) for name, value in re.findall(r"(CNT_\w+)\s*=\s*\d+'d(\d+)", body)}
