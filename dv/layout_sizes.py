"""Reduced layout sizes, read from syn/sizes.mk"""

import re
from pathlib import Path

SIZES_FILE = Path(__file__).resolve().parents[1] / "syn" / "sizes.mk"


def variables(path=SIZES_FILE):
    """Every variable of the file, with its $(NAME) references expanded."""
    text = re.sub(r"\\\n", " ", Path(path).read_text())
    raw = {}
    for line in text.splitlines():
        match = re.match(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s*:?=\s*(.*?)\s*$", line.split("#")[0])
        if match:
            raw[match.group(1)] = match.group(2)

    def expand(value, depth=0):
        if depth > 8:
            raise ValueError(f"{path}: references nest too deep in {value!r}")

        def lookup(match):
            if match.group(1) not in raw:
                raise ValueError(f"{path}: {match.group(1)} is not defined")
            return expand(raw[match.group(1)], depth + 1)

        return re.sub(r"\$\(([A-Za-z_][A-Za-z0-9_]*)\)", lookup, value)

    return {name: expand(value) for name, value in raw.items()
            if not value.startswith("$(subst")}


def unit_params(unit, path=SIZES_FILE):
    """The layout parameters of one unit (BNV_LAYOUT_PARAMS_<unit>) as NAME: value."""
    name = f"BNV_LAYOUT_PARAMS_{unit}"
    values = variables(path)
    if name not in values:
        raise ValueError(f"{path}: {name} is not defined")
    words = values[name].split()
    if len(words) % 2 or not all(value.isdigit() for value in words[1::2]):
        raise ValueError(f"{path}: cannot read {name}: {values[name]!r}")
    return {key: int(value) for key, value in zip(words[::2], words[1::2])}
