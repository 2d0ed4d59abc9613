#!/usr/bin/env python3
"""Checks sw/chan/elb_chan_regs.h against the register map of doc/chan/interface.rst and the
register addresses of rtl/chan/elb_chan_pkg.sv, or the three files given as arguments."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "sw"))
from check_header import Evaluator, parse_header  # noqa: E402

COUNTERS = ("ALIGN_ERRORS", "BREAKS", "DROPS0", "DROPS1", "SATURATIONS", "UPSETS")
CONSTANTS = {"ELB_CHAN_CHANNELS": 32, "ELB_CHAN_PORT_CHANNELS": 16, "ELB_CHAN_GAIN_ONE": 0x1000}
PACKAGE_RE = re.compile(r"localparam\s+logic\s*\[[^\]]*\]\s+REG_(\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+)\s*;")
NAME_RE = re.compile(r"``([A-Z][A-Z0-9_]*)(\[c\])?``$")
BITS_RE = re.compile(r"(\d+)(?::(\d+))?$")


class SpecError(Exception):
    pass


def list_tables(lines, heading):
    """Rows of every list-table in the section under a heading, header row first."""
    start = [i for i, line in enumerate(lines) if line.strip() == heading
             and i + 1 < len(lines) and re.match(r"-{3,}$", lines[i + 1].strip())]
    if len(start) != 1:
        raise SpecError(f"section '{heading}' found {len(start)} times")
    tables, rows = [], None
    for line in lines[start[0] + 2:]:
        if re.match(r"-{3,}$", line.strip()) and rows is None and tables:
            break
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif rows is not None and line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif rows is not None and line.startswith("       ") and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif rows is not None and line.strip() and not line.startswith(" "):
            rows = None
            if len(tables) == 2:
                break
    return tables


def parse_spec(text):
    tables = list_tables(text.splitlines(), "Register map")
    if len(tables) < 2:
        raise SpecError("the register map needs a register table and a field table")
    registers, fields = tables[0], tables[1]
    if registers[0][:4] != ["Address", "Name", "Access", "Reset"]:
        raise SpecError(f"register table: unexpected header {registers[0]}")
    if fields[0][:3] != ["Register", "Bits", "Field"]:
        raise SpecError(f"field table: unexpected header {fields[0]}")
    spec = {}
    for row in registers[1:]:
        name = NAME_RE.match(row[1])
        address = re.match(r"0x([0-9A-Fa-f]+)( \+ 4c)?$", row[0])
        if not name or not address or bool(name.group(2)) != bool(address.group(2)):
            raise SpecError(f"register row {row[:2]}: cannot parse")
        spec[name.group(1)] = {"address": int(address.group(1), 16), "indexed": bool(name.group(2)),
                               "reset": int(row[3], 0), "fields": {}}
    for row in fields[1:]:
        bits = BITS_RE.match(row[1])
        field = NAME_RE.match(row[2])
        if not bits or not field:
            raise SpecError(f"field row {row[:3]}: cannot parse")
        high = int(bits.group(1))
        low = int(bits.group(2)) if bits.group(2) else high
        owners = COUNTERS if row[0] == "counters" else [NAME_RE.match(row[0]).group(1)] \
            if NAME_RE.match(row[0]) else []
        for owner in owners:
            if owner not in spec:
                raise SpecError(f"field row {row[:3]}: no register {owner}")
            spec[owner]["fields"][field.group(1)] = (low, high - low + 1)
        if not owners:
            raise SpecError(f"field row {row[:3]}: cannot parse the register")
    return spec


def main():
    spec_path, header_path, package_path = (
        [Path(arg) for arg in sys.argv[1:4]] if len(sys.argv) == 4 else
        [ROOT / "doc" / "chan" / "interface.rst", ROOT / "sw" / "chan" / "elb_chan_regs.h",
         ROOT / "rtl" / "chan" / "elb_chan_pkg.sv"])
    try:
        spec = parse_spec(spec_path.read_text())
        macros = parse_header(header_path.read_text())
        package = {name: int(value.replace("_", ""), 16)
                   for name, value in PACKAGE_RE.findall(package_path.read_text())}
    except (OSError, SpecError) as error:
        print(f"check_header: {error}", file=sys.stderr)
        return 1
    evaluator = Evaluator(macros)
    errors = []
    expected = dict(CONSTANTS)
    for name, register in spec.items():
        expected[f"ELB_CHAN_{name}_RESET"] = register["reset"]
        for field, (low, width) in register["fields"].items():
            expected[f"ELB_CHAN_{name}_{field}_SHIFT"] = low
            expected[f"ELB_CHAN_{name}_{field}_MASK"] = ((1 << width) - 1) << low
        macro = f"ELB_CHAN_{name}"
        package_name = f"{name}_BASE" if register["indexed"] else name
        if package.get(package_name) != register["address"]:
            errors.append(f"REG_{package_name}: package {package.get(package_name)}, "
                          f"spec {register['address']:#05x}")
        if macro not in macros:
            errors.append(f"{macro}: missing from the header")
            continue
        if register["indexed"] != bool(macros[macro][0]):
            errors.append(f"{macro}: indexed in one of spec and header only")
            continue
        base = evaluator.value(macro, 0)
        stride = evaluator.value(macro, 1) - base if register["indexed"] else 4
        if (base, stride) != (register["address"], 4):
            errors.append(f"{macro}: offset {base:#05x}, spec {register['address']:#05x}")
    for macro, want in expected.items():
        if macro not in macros:
            errors.append(f"{macro}: missing from the header")
        elif evaluator.value(macro) & 0xFFFFFFFF != want:
            errors.append(f"{macro}: header {evaluator.value(macro):#x}, spec {want:#x}")
    for macro in macros:
        if macro not in expected and macro[len("ELB_CHAN_"):] not in spec and macro != "ELB_CHAN_FIELD":
            errors.append(f"{macro}: not a register, field or constant of the spec")
    for error in errors:
        print(f"check_header: {error}", file=sys.stderr)
    if errors:
        print(f"check_header: {len(errors)} differences", file=sys.stderr)
        return 1
    fields = sum(len(register["fields"]) for register in spec.values())
    print(f"check_header: {len(spec)} channelizer registers and {fields} fields agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
