"""Constants read from the shared RTL include file."""

import os
import re
from pathlib import Path

_DEFINE = re.compile(r"^\s*`define\s+(\w+)\s+(.*?)\s*(//.*)?$")
_SIZED = re.compile(r"^(\d+)?'([bdhBDH])([0-9a-fA-F_]+)$")
_RANGE = re.compile(r"^(\d+)\s*:\s*(\d+)$")


def defs_path():
    # TRO_DEFS_VH lets a build point at another copy of the file
    override = os.environ.get("TRO_DEFS_VH")
    if override:
        return Path(override)
    repo_root = Path(__file__).resolve().parents[3]
    return repo_root / "rtl" / "tro_defs.vh"


def _parse_value(text):
    text = text.strip()
    if re.fullmatch(r"\d+", text):
        return int(text)
    sized = _SIZED.match(text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    bit_range = _RANGE.match(text)
    if bit_range:
        return (int(bit_range.group(1)), int(bit_range.group(2)))
    raise ValueError(f"unrecognised define value {text!r}")


def parse(path):
    table = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        match = _DEFINE.match(line)
        if not match:
            continue
        name, text = match.group(1), match.group(2)
        if name.endswith("_VH") and text == "":
            continue
        try:
            table[name] = _parse_value(text)
        except ValueError as error:
            raise ValueError(f"{path}:{number}: {error}") from None
    return table


DEFINES = parse(defs_path())


def value(name):
    result = DEFINES[name]
    if isinstance(result, tuple):
        raise TypeError(f"{name} is a bit range, not a value")
    return result


def field(name):
    """Return (lsb, width) of a bit range or single-bit define."""
    result = DEFINES[name]
    if isinstance(result, tuple):
        high, low = result
        if high < low:
            raise ValueError(f"{name} has a descending range {high}:{low}")
        return low, high - low + 1
    return result, 1


def fields(prefix, skip_suffix="_W"):
    """All fields with a common prefix, keyed by lower-case suffix."""
    found = {}
    for name in DEFINES:
        if name.startswith(prefix) and not name.endswith(skip_suffix):
            found[name[len(prefix):].lower()] = field(name)
    return found
