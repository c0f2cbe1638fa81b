"""The C register header against the register map of the interface specification."""

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tro_regs.h"

# Index ranges of the map: p path, n node, b bundle, v VC, d soft decoder,
# i counter
RANGES = {"p": range(8), "n": range(16), "b": range(4), "v": range(2), "d": range(2)}
PATH_COUNTERS = 15
BUNDLE_COUNTERS = 5
RX_COUNTERS = 2
COUNTER_ARRAYS = {"PATH_CNT": PATH_COUNTERS, "BUNDLE_CNT": BUNDLE_COUNTERS, "RX_CNT": RX_COUNTERS}


def spec_tables():
    """Every list-table of the specification, keyed by its section title."""
    lines = SPEC.read_text().splitlines()
    tables = {}
    title = None
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and re.fullmatch(r"[~=\-^]{3,}", lines[number + 1]) and line.strip():
            title = line.strip()
        if line.strip() == ".. list-table::":
            rows = []
            for row_line in lines[number + 1:]:
                if row_line and not row_line.startswith(" "):
                    break
                stripped = row_line.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
            tables.setdefault(title, []).append(rows)
    return tables


def header_macros():
    """Object-like macros as integers and function-like ones as Python callables."""
    text = HEADER.read_text().replace("\\\n", " ")
    values = {}
    functions = {}
    for match in re.finditer(r"^#define\s+(\w+)(\(([\w, ]*)\))?\s+(.*)$", text, re.MULTILINE):
        name, _, params, body = match.groups()
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        if not body:
            continue
        expression = re.sub(r"\(unsigned\)", "", body)
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
        if params is None:
            try:
                values[name] = eval(expression, {}, dict(values))  # noqa: S307
            except (NameError, SyntaxError):
                pass
        else:
            arguments = [a.strip() for a in params.split(",")]
            functions[name] = (arguments, expression)
    return values, functions


def call(functions, name, **arguments):
    parameters, expression = functions[name]
    return eval(expression, {}, {p: arguments[p] for p in parameters})  # noqa: S307


def literal(text):
    return int(text.replace("`", "").replace(",", ""), 0)


def bare(name):
    return name.replace("`", "").split("[")[0]


@pytest.fixture(scope="module")
def tables():
    return spec_tables()


@pytest.fixture(scope="module")
def macros():
    return header_macros()


def register_map(tables):
    (rows,) = tables["Register map"]
    assert rows[0][:4] == ["Address", "Name", "Access", "Reset"]
    return rows[1:]


def address_of(formula, **index):
    """0x0C0 + 8b + 4v and the like, evaluated for one index set."""
    expression = re.sub(r"(0x[0-9A-Fa-f]+|\d+)([pnbvdi])", r"\1*\2", formula)
    return eval(expression, {}, index)  # noqa: S307


def index_sets(formula):
    names = [n for n in "pnbvd" if re.search(r"\d" + n, formula)]
    sets = [{}]
    for name in names:
        sets = [dict(s, **{name: k}) for s in sets for k in RANGES[name]]
    return sets


def test_every_register_address(tables, macros):
    values, functions = macros
    checked = 0
    for row in register_map(tables):
        formula, name = row[0], bare(row[1])
        macro = "TRO_REG_" + name
        if name in COUNTER_ARRAYS:
            count = COUNTER_ARRAYS[name]
            for index in index_sets(formula.replace("4i", "")):
                for i in range(count):
                    expected = address_of(formula, i=i, **index)
                    arguments = dict(index, i=i)
                    argument_names = functions[macro][0]
                    got = call(functions, macro, **dict(zip(argument_names, arguments.values())))
                    assert got == expected, f"{macro}{tuple(arguments.values())}"
                    checked += 1
            continue
        if macro in values:
            assert values[macro] == literal(formula), macro
            checked += 1
            continue
        assert macro in functions, f"{macro} missing from the header"
        for index in index_sets(formula):
            argument_names = functions[macro][0]
            got = call(functions, macro, **dict(zip(argument_names, index.values())))
            assert got == address_of(formula, **index), f"{macro}{tuple(index.values())}"
            checked += 1
    assert checked > 230


def test_reset_values(tables, macros):
    values, _ = macros
    for row in register_map(tables):
        name, reset = bare(row[1]), literal(row[3])
        if name == "ID":
            assert values["TRO_ID_VALUE"] == reset
        elif reset != 0:
            assert values.get("TRO_RESET_" + name) == reset, f"TRO_RESET_{name}"
        else:
            assert "TRO_RESET_" + name not in values or values["TRO_RESET_" + name] == 0


def field_rows(tables):
    rows = []
    for title in ("Identification and sizes", "Configuration", "Health and power settings", "Status"):
        field_tables = [table for table in tables[title] if table[0][:3] == ["Register", "Field", "Bits"]]
        assert field_tables, title
        for table in field_tables:
            header = table[0]
            for row in table[1:]:
                rows.append((bare(row[0]), row[1].replace("`", ""), row[2], row[3] if header[3] == "Reset" else None))
    return rows


def test_field_shifts_and_masks(tables, macros):
    values, _ = macros
    checked = 0
    for register, field, bits, _ in field_rows(tables):
        high, _, low = bits.partition(":")
        high = int(high)
        low = int(low) if low else high
        mask = ((1 << (high - low + 1)) - 1) << low
        if register == "ID":
            continue
        prefix = "TRO_" + register if field == register else f"TRO_{register}_{field}"
        assert values.get(prefix + "_SHIFT") == low, prefix + "_SHIFT"
        assert values.get(prefix + "_MASK") == mask, prefix + "_MASK"
        checked += 1
    assert checked > 45


def test_field_resets_match_register_resets(tables):
    """The field tables and the map agree on reset values."""
    resets = {bare(row[1]): literal(row[3]) for row in register_map(tables)}
    composed = {}
    for register, field, bits, reset in field_rows(tables):
        if reset is None:
            continue
        low = int(bits.partition(":")[2] or bits)
        composed[register] = composed.get(register, 0) | (literal(reset) << low)
    for register, value in composed.items():
        assert resets[register] == value, register


def numbered(tables, title, column_titles):
    found = []
    for table in tables[title]:
        if table[0][:2] == column_titles:
            found.extend((int(row[0]), row[1].replace("`", "")) for row in table[1:])
    return found


def test_interrupt_bits(tables, macros):
    values, _ = macros
    bits = numbered(tables, "Interrupts", ["Bit", "Name"])
    assert len(bits) == 8
    for bit, name in bits:
        assert values["TRO_IRQ_" + name] == 1 << bit, name
    assert values["TRO_IRQ_ALL"] == (1 << len(bits)) - 1


def test_counter_indices(tables, macros):
    values, _ = macros
    path = numbered(tables, "Counters", ["i", "Path counter"])
    bundle = numbered(tables, "Counters", ["i", "Bundle counter"])
    receive = numbered(tables, "Counters", ["i", "Receive adapter counter"])
    assert len(path) == PATH_COUNTERS and len(bundle) == BUNDLE_COUNTERS
    assert len(receive) == RX_COUNTERS
    for index, name in path:
        assert values["TRO_PATH_CNT_" + name] == index, name
    for index, name in bundle:
        assert values["TRO_BUNDLE_CNT_" + name] == index, name
    for index, name in receive:
        assert values["TRO_RX_CNT_" + name] == index, name
    assert values["TRO_PATH_CNT_COUNT"] == PATH_COUNTERS
    assert values["TRO_BUNDLE_CNT_COUNT"] == BUNDLE_COUNTERS
    assert values["TRO_RX_CNT_COUNT"] == RX_COUNTERS
    assert values["TRO_COUNTER_MAX"] == 0xFFFFFFFF


def test_path_state_codes(tables, macros):
    values, _ = macros
    (table,) = tables["Path states"]
    for row in table[1:]:
        assert values["TRO_STATE_" + row[0]] == int(row[1]), row[0]
