#!/usr/bin/env python3
"""Checks sw/chan/elb_chan_regs.h against the register map, fields and reset values of
rtl/chan/elb_chan_pkg.sv."""
import math
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
PACKAGE = ROOT / "rtl" / "chan" / "elb_chan_pkg.sv"
HEADER = ROOT / "sw" / "chan" / "elb_chan_regs.h"
sys.path.insert(0, str(ROOT / "sw"))
from check_header import Evaluator, parse_header  # noqa: E402

PARAM_RE = re.compile(r"localparam\s+(?:int\s+unsigned|logic\s*(?:\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);")
LITERAL_RE = re.compile(r"\b\d*'([hdb])([0-9A-Fa-f_]+)")
COUNTERS = ("ALIGN_ERRORS", "BREAKS", "DROPS0", "DROPS1", "SATURATIONS", "UPSETS")
ALARMS = ("ALIGN", "OVERFLOW0", "OVERFLOW1", "SATURATION")


def package_values(text):
    """Integer value of every localparam that is a number or an expression of numbers."""
    values = {}
    for name, expression in PARAM_RE.findall(text):
        expression = LITERAL_RE.sub(
            lambda m: str(int(m.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[m.group(1)])),
            expression)
        expression = expression.replace("$clog2", "clog2")
        try:
            values[name] = eval(expression, {"clog2": lambda v: math.ceil(math.log2(v))}, dict(values))
        except (NameError, SyntaxError, TypeError):
            continue
    return values


def expected_macros(p):
    def field(register, name, low, width):
        return {f"ELB_CHAN_{register}_{name}_SHIFT": low,
                f"ELB_CHAN_{register}_{name}_MASK": ((1 << width) - 1) << low}

    expected = {"ELB_CHAN_CHANNELS": p["CHANNELS"], "ELB_CHAN_PORT_CHANNELS": p["PORT_CHANNELS"],
                "ELB_CHAN_ID_RESET": p["ID_VALUE"], "ELB_CHAN_VERSION_RESET": p["VERSION_VALUE"],
                "ELB_CHAN_CONTROL_RESET": 1 << p["CONTROL_ENABLE"],
                "ELB_CHAN_BLOCK_LEN_RESET": p["BLOCK_LEN_RESET"],
                "ELB_CHAN_CHAN_MASK_RESET": (1 << p["CHANNELS"]) - 1,
                "ELB_CHAN_ALARM_RESET": 0, "ELB_CHAN_ALARM_MASK_RESET": (1 << p["ALARM_W"]) - 1,
                "ELB_CHAN_COUNT_RESET": 0, "ELB_CHAN_GAIN_RESET": p["GAIN_ONE"],
                "ELB_CHAN_GAIN_FRAC_BITS": p["GAIN_FRAC"]}
    for name, value in p.items():
        if name.startswith("REG_") and name != "REG_GAIN_BASE":
            expected[f"ELB_CHAN_{name[4:]}"] = value
    expected.update(field("CONTROL", "ENABLE", p["CONTROL_ENABLE"], 1))
    expected.update(field("CONTROL", "REALIGN", p["CONTROL_REALIGN"], 1))
    expected.update(field("BLOCK_LEN", "LENGTH", 0, p["BLOCK_LEN_W"]))
    expected.update(field("CHAN_MASK", "ENABLE", 0, p["CHANNELS"]))
    expected.update(field("STATUS", "ENABLED", p["STATUS_ENABLED"], 1))
    expected.update(field("STATUS", "ALIGNED", p["STATUS_ALIGNED"], 1))
    expected.update(field("STATUS", "HISTORY_FULL", p["STATUS_HISTORY_FULL"], 1))
    expected.update(field("STATUS", "SLOTS0", p["STATUS_SLOTS0_LSB"], p["SLOT_COUNT_W"]))
    expected.update(field("STATUS", "SLOTS1", p["STATUS_SLOTS1_LSB"], p["SLOT_COUNT_W"]))
    expected.update(field("STATUS", "ALARM", p["STATUS_ALARM_LSB"], p["ALARM_W"]))
    for alarm in ALARMS:
        expected.update(field("ALARM", alarm, p[f"ALARM_{alarm}"], 1))
        expected.update(field("ALARM_MASK", alarm, p[f"ALARM_{alarm}"], 1))
    expected.update(field("COUNT", "VALUE", 0, p["COUNT_W"]))
    expected.update(field("GAIN", "VALUE", 0, p["GAIN_W"]))
    return expected


def main():
    p = package_values(PACKAGE.read_text())
    macros = parse_header(HEADER.read_text())
    evaluator = Evaluator(macros)
    errors = []
    try:
        expected = expected_macros(p)
    except KeyError as error:
        print(f"check_header: {PACKAGE.name} has no constant {error}", file=sys.stderr)
        return 1
    for macro, want in expected.items():
        if macro not in macros:
            errors.append(f"{macro}: missing from the header")
        elif evaluator.value(macro) & 0xFFFFFFFF != want:
            errors.append(f"{macro}: header {evaluator.value(macro):#x}, package {want:#x}")
    if "ELB_CHAN_GAIN" not in macros:
        errors.append("ELB_CHAN_GAIN: missing from the header")
    else:
        base = evaluator.value("ELB_CHAN_GAIN", 0)
        last = evaluator.value("ELB_CHAN_GAIN", p["CHANNELS"] - 1)
        if base != p["REG_GAIN_BASE"] or last - base != 4 * (p["CHANNELS"] - 1):
            errors.append(f"ELB_CHAN_GAIN: offset {base:#05x}, package {p['REG_GAIN_BASE']:#05x}")
    for macro in macros:
        if macro not in expected and macro not in ("ELB_CHAN_GAIN", "ELB_CHAN_FIELD"):
            errors.append(f"{macro}: not a register, field or constant of the package")
    for error in errors:
        print(f"check_header: {error}", file=sys.stderr)
    if errors:
        print(f"check_header: {len(errors)} differences", file=sys.stderr)
        return 1
    print(f"check_header: {len(expected) + 1} channelizer macros agree with the package")
    return 0


if __name__ == "__main__":
    sys.exit(main())
