#!/usr/bin/env python3
"""Checks sw/elb_tiadc_regs.h against the register and field tables of doc/interface.rst, or
the two files given as arguments."""
import ast
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "elb_tiadc_regs.h"
REGISTER_TABLES = ("System registers", "Converter registers")
FIELD_HEADING = "Register fields"
ACCESS = {"RO", "RW", "W1C", "CLR"}

VALUE_RE = re.compile(r"(-?(?:0x[0-9A-Fa-f]+|\d+))(?: \((\w+)\))?$")
ADDRESS_RE = re.compile(r"0x([0-9A-Fa-f]+)(?: \+ 4([kc]))?$")
NAME_RE = re.compile(r"``([A-Z][A-Z0-9_]*)(?:\[([kc])\])?``(?:, ([kc]) = 0\.\.\d+)?$")
BITS_RE = re.compile(r"(\d+)(?::(\d+))?$")


class SpecError(Exception):
    pass


def parse_values(text, where):
    """'0x10', or '1 (GOS), 0 (GO)': a value per tag, '' for an untagged value."""
    values = {}
    for item in text.split(","):
        match = VALUE_RE.match(item.strip())
        if not match:
            raise SpecError(f"{where}: cannot parse reset value '{item.strip()}'")
        values[match.group(2) or ""] = int(match.group(1), 0)
    if "" in values and len(values) > 1:
        raise SpecError(f"{where}: untagged and tagged reset values mixed")
    return values


def list_table_rows(lines, title):
    start = [i for i, line in enumerate(lines) if line.strip() == f".. list-table:: {title}"]
    if len(start) != 1:
        raise SpecError(f"list-table '{title}' found {len(start)} times")
    rows = []
    for number in range(start[0] + 1, len(lines)):
        line = lines[number]
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif not line.strip() or (not rows and line.startswith("   :")):
            continue
        elif line.startswith(" "):
            raise SpecError(f"{SPEC.name}:{number + 1}: cannot parse table line '{line}'")
        else:
            break
    return rows


def parse_registers(lines):
    registers = {}
    for title in REGISTER_TABLES:
        rows = list_table_rows(lines, title)
        if not rows or rows[0][:4] != ["Address", "Name", "Access", "Reset"]:
            raise SpecError(f"'{title}': unexpected header row {rows[:1]}")
        for row in rows[1:]:
            where = f"'{title}' row {row[:2]}"
            address = ADDRESS_RE.match(row[0]) if len(row) == 5 else None
            name = NAME_RE.match(row[1]) if len(row) == 5 else None
            if not address or not name or row[2] not in ACCESS:
                raise SpecError(f"{where}: cannot parse")
            if address.group(2) != name.group(2) or name.group(2) != name.group(3):
                raise SpecError(f"{where}: address and name disagree on the index")
            registers[name.group(1)] = {
                "address": int(address.group(1), 16),
                "indexed": address.group(2) is not None,
                "reset": parse_values(row[3], where),
                "fields": {},
            }
    return registers


def parse_fields(lines, registers):
    heading = [i for i, line in enumerate(lines) if line.strip() == FIELD_HEADING]
    if len(heading) != 1:
        raise SpecError(f"heading '{FIELD_HEADING}' found {len(heading)} times")
    rules = [i for i in range(heading[0] + 2, len(lines)) if re.match(r"=+( +=+)+$", lines[i])]
    if len(rules) < 3:
        raise SpecError("field table: no simple table after its heading")
    first, second, last = rules[0], rules[1], rules[2]
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[first])]
    header_row = [lines[first + 1][a:b].strip() for a, b in spans]

    def cells(line):
        pieces = [line[a:(spans[n + 1][0] if n + 1 < len(spans) else len(line))]
                  for n, (a, _) in enumerate(spans)]
        for a, _ in spans[1:]:
            if line[a - 1:a].strip():
                raise SpecError(f"field table: text across a column edge in '{line}'")
        return [piece.strip() for piece in pieces]

    if second != first + 2:
        raise SpecError("field table: the header row must be one line")
    rows = []
    for number in range(second + 1, last):
        line = lines[number]
        if not line.strip():
            raise SpecError(f"{SPEC.name}:{number + 1}: blank line inside the field table")
        row = cells(line)
        if row[0]:
            rows.append(row)
        elif rows:
            rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], row)]
        else:
            raise SpecError(f"{SPEC.name}:{number + 1}: continuation line first")
    if header_row[:5] != ["Register", "Bits", "Field", "Access", "Reset"]:
        raise SpecError(f"field table: unexpected header row {header_row}")
    for row in rows:
        where = f"field row {row[:3]}"
        bits = BITS_RE.match(row[1])
        if row[0] not in registers or not bits or not re.match(r"[A-Z][A-Z0-9_]*$", row[2]) \
                or row[3] not in ACCESS:
            raise SpecError(f"{where}: cannot parse")
        high = int(bits.group(1))
        low = int(bits.group(2)) if bits.group(2) else high
        if not 31 >= high >= low >= 0 or row[2] in registers[row[0]]["fields"]:
            raise SpecError(f"{where}: bad bit range or repeated field")
        registers[row[0]]["fields"][row[2]] = {"low": low, "width": high - low + 1,
                                                "reset": parse_values(row[4], where)}


def check_spec(registers):
    """The fields of a register do not overlap and add up to its reset value."""
    errors = []
    for name, register in registers.items():
        if not register["fields"]:
            errors.append(f"{name}: no fields in the field table")
        used = 0
        tags = set(register["reset"])
        composed = dict.fromkeys(tags, 0)
        for field, spec in register["fields"].items():
            mask = ((1 << spec["width"]) - 1) << spec["low"]
            if used & mask:
                errors.append(f"{name}.{field}: overlaps another field")
            used |= mask
            field_tags = set(spec["reset"])
            if field_tags != {""} and field_tags != tags:
                errors.append(f"{name}.{field}: reset tags {sorted(field_tags)} differ from the register's")
            for tag in tags:
                value = spec["reset"].get(tag, spec["reset"].get(""))
                if not 0 <= value < (1 << spec["width"]):
                    errors.append(f"{name}.{field}: reset {value} does not fit {spec['width']} bits")
                composed[tag] |= (value << spec["low"]) & mask
        for tag in tags:
            if composed[tag] != register["reset"][tag] & 0xFFFFFFFF:
                errors.append(f"{name}: reset {register['reset'][tag]:#010x} {tag} is not the sum "
                              f"of its fields' resets {composed[tag]:#010x}")
    return errors


class Evaluator:
    """Integer value of a header macro, for the few operators a register header uses."""

    OPERATORS = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b,
                 ast.Mult: lambda a, b: a * b, ast.LShift: lambda a, b: a << b,
                 ast.RShift: lambda a, b: a >> b, ast.BitOr: lambda a, b: a | b,
                 ast.BitAnd: lambda a, b: a & b}

    def __init__(self, macros):
        self.macros = macros

    def value(self, name, argument=None):
        params, body = self.macros[name]
        body = re.sub(r"\(u?int32_t\)", "", body)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]?[lL]*\b", r"\1", body)
        bound = dict(zip(params, [argument] * len(params)))
        return self.evaluate(ast.parse(body.strip(), mode="eval").body, bound)

    def evaluate(self, node, bound):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            return bound[node.id] if node.id in bound else self.value(node.id)
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, (ast.USub, ast.Invert)):
            operand = self.evaluate(node.operand, bound)
            return -operand if isinstance(node.op, ast.USub) else ~operand & 0xFFFFFFFF
        if isinstance(node, ast.BinOp) and type(node.op) in self.OPERATORS:
            return self.OPERATORS[type(node.op)](self.evaluate(node.left, bound),
                                                 self.evaluate(node.right, bound))
        raise ValueError(f"unsupported expression {ast.dump(node)}")


def parse_header(text):
    macros = {}
    text = text.replace("\\\n", " ")
    for line in text.splitlines():
        match = re.match(r"#define\s+(ELB_\w+)(\(([\w, ]*)\))?\s+(.+?)\s*(/\*.*)?$", line)
        if match:
            params = [p.strip() for p in match.group(3).split(",")] if match.group(2) else []
            macros[match.group(1)] = (params, match.group(4))
    return macros


def check_header(registers, macros):
    errors = []
    evaluator = Evaluator(macros)
    expected = {}
    for name, register in registers.items():
        expected[f"ELB_{name}"] = ("address", register)
        for tag in register["reset"]:
            expected[f"ELB_{name}_RESET" + (f"_{tag.upper()}" if tag else "")] = \
                ("reset", register["reset"][tag] & 0xFFFFFFFF)
        for field, spec in register["fields"].items():
            expected[f"ELB_{name}_{field}_SHIFT"] = ("value", spec["low"])
            expected[f"ELB_{name}_{field}_MASK"] = \
                ("value", ((1 << spec["width"]) - 1) << spec["low"])
    for macro, (kind, want) in expected.items():
        if macro not in macros:
            errors.append(f"{macro}: missing from the header")
            continue
        try:
            if kind == "address":
                if want["indexed"] != bool(macros[macro][0]):
                    errors.append(f"{macro}: indexed in one of spec and header only")
                    continue
                base = evaluator.value(macro, 0)
                stride = evaluator.value(macro, 1) - base if want["indexed"] else 4
                if (base, stride) != (want["address"], 4):
                    errors.append(f"{macro}: offset {base:#05x} stride {stride}, "
                                  f"spec {want['address']:#05x} stride 4")
            else:
                got = evaluator.value(macro) & 0xFFFFFFFF
                if got != want:
                    errors.append(f"{macro}: header {got:#x}, spec {want:#x}")
        except (KeyError, ValueError, SyntaxError) as error:
            errors.append(f"{macro}: cannot evaluate '{macros[macro][1]}' ({error})")
    for macro in macros:
        if macro not in expected and re.search(r"_(SHIFT|MASK|RESET(_[A-Z0-9]+)?)$", macro):
            errors.append(f"{macro}: not a register, field or reset value of the spec")
    return errors


def main():
    spec, header = (Path(sys.argv[1]), Path(sys.argv[2])) if len(sys.argv) == 3 else (SPEC, HEADER)
    try:
        lines = spec.read_text().splitlines()
        registers = parse_registers(lines)
        parse_fields(lines, registers)
        macros = parse_header(header.read_text())
    except (OSError, SpecError) as error:
        print(f"check_header: {error}", file=sys.stderr)
        return 1
    errors = check_spec(registers) + check_header(registers, macros)
    for error in errors:
        print(f"check_header: {error}", file=sys.stderr)
    fields = sum(len(register["fields"]) for register in registers.values())
    if errors:
        print(f"check_header: {len(errors)} differences", file=sys.stderr)
        return 1
    print(f"check_header: {len(registers)} registers and {fields} fields agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
