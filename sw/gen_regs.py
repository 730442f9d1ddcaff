#!/usr/bin/env python3
"""Register header generator for Thame-CTP."""

import argparse
import difflib
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tct_regs.h"
PACKAGE = ROOT / "rtl" / "tct_pkg.sv"

# Package bases of the counter blocks, by the first register of each block
MONITOR_BASES = {
    "LINK": "LINK_COUNT",
    "TRIG": "TRIG_RAW_COUNT",
    "COMPACT": "OVERFLOW_COUNT",
    "READOUT": "EVENT_COUNT",
    "TIMEBASE": "SYNC_MISMATCH",
    "SOURCE": "SOURCE_COUNT",
    "HIST_RATE": "HIST_RATE",
    "HIST_ENERGY": "HIST_ENERGY",
}

# Package strides, by register and index letter
STRIDES = {
    "SINGLE_STRIDE": ("SINGLE_CTRL", "i"),
    "PAIR_STRIDE": ("PAIR_CTRL", "i"),
    "MON_LINK_STRIDE": ("LINK_COUNT", "l"),
}

BIT_RANGE = re.compile(r"\[(\d+)(?::(\d+))?\]")
LITERAL = re.compile(r"``([A-Za-z0-9_<>]+)``")


class Register:
    def __init__(self, address, name, access, reset, fields):
        self.address_text = address
        self.name = name.replace("<n>", "")
        self.access = access
        self.reset_text = reset
        self.fields_text = fields
        self.base, self.terms, self.list_stride = parse_address(address)
        self.params = [letter for _, letter in self.terms]
        self.fields = parse_fields(self.name, fields)
        self.indices = parse_indices(fields)

    def stride(self, letter):
        for step, name in self.terms:
            if name == letter:
                return step
        return None


def parse_number(text):
    text = text.strip().replace(",", "")
    if re.fullmatch(r"0[xX][0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def parse_address(text):
    """Return the base address, the index terms and, for a list, its index term."""
    text = text.strip()
    if "," in text:
        values = [parse_number(part) for part in text.split(",")]
        if None in values or len(values) < 2:
            raise ValueError(f"address list {text!r} is not understood")
        step = values[1] - values[0]
        if any(b - a != step for a, b in zip(values, values[1:])):
            raise ValueError(f"address list {text!r} has no constant step")
        return values[0], [(step, "i")], len(values)
    parts = [part.strip() for part in text.split("+")]
    base = parse_number(parts[0])
    if base is None:
        raise ValueError(f"address {text!r} is not understood")
    terms = []
    for part in parts[1:]:
        match = re.fullmatch(r"(0[xX][0-9A-Fa-f]+|\d+)([a-z])", part)
        if not match:
            raise ValueError(f"address term {part!r} in {text!r} is not understood")
        terms.append((parse_number(match.group(1)), match.group(2)))
    return base, terms, None


def words_to_name(text, register):
    words = re.findall(r"[A-Za-z0-9]+", text.split("(")[0])
    words = [word.upper() for word in words if word.upper() not in register.split("_")]
    return "_".join(words)


def parse_fields(register, text):
    """Return (name, msb, lsb) for every bit range in a field description."""
    matches = list(BIT_RANGE.finditer(text))
    fields = []
    for position, match in enumerate(matches):
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        end = matches[position + 1].start() if position + 1 < len(matches) else len(text)
        tail = text[match.end():end].split(",")[0]
        literal = LITERAL.search(tail)
        if literal:
            name = literal.group(1)
        elif len(matches) == 1:
            name = ""
        else:
            name = words_to_name(tail, register)
        fields.append((name, msb, lsb))
    return fields


def parse_indices(text):
    """Return (name, value) pairs of a list such as ': 0 late, 1 missing'."""
    if ":" not in text:
        return []
    tail = text.split(":", 1)[1]
    pairs = re.findall(r"(\d+)\s+([a-z][a-z ]*?)\s*(?:,|$)", tail)
    return [(name.strip().upper().replace(" ", "_"), int(value)) for value, name in pairs]


def read_section(lines, title):
    for index, line in enumerate(lines):
        if line.strip() == title and index + 1 < len(lines):
            underline = lines[index + 1].strip()
            if underline and set(underline) <= set("=-~^") and len(underline) >= len(title):
                return index + 2
    raise ValueError(f"section {title!r} not found")


def parse_list_table(lines, start):
    """Return the rows of the first list-table at or after line start."""
    index = start
    while index < len(lines) and not lines[index].strip().startswith(".. list-table::"):
        index += 1
    if index == len(lines):
        raise ValueError("list-table not found")
    index += 1
    rows = []
    while index < len(lines):
        line = lines[index]
        stripped = line.strip()
        if stripped.startswith("* -"):
            rows.append([stripped[3:].strip()])
        elif stripped.startswith("-") and rows and line.startswith("     "):
            rows[-1].append(stripped[1:].strip())
        elif stripped.startswith(":") or not stripped:
            pass
        elif not line.startswith(" "):
            break
        elif rows:
            rows[-1][-1] += " " + stripped
        index += 1
    return rows, index


def parse_document(path):
    lines = path.read_text(encoding="utf-8").splitlines()
    start = read_section(lines, "Registers")
    rows, end = parse_list_table(lines, start)
    header, body = rows[0], rows[1:]
    if header != ["Address", "Name", "Access", "Reset", "Fields"]:
        raise ValueError(f"register table header {header} is not understood")
    registers = []
    for row in body:
        if len(row) != 5:
            raise ValueError(f"register row {row} does not have five cells")
        address, name, access, reset, fields = row
        registers.append(Register(address, name.strip("`"), access, reset, fields))

    interrupts = []
    for line in lines[end:]:
        if line.startswith("Interrupt status bits:"):
            text = line
            following = lines[lines.index(line) + 1:]
            for extra in following:
                if not extra.strip():
                    break
                text += " " + extra.strip()
            for match in re.finditer(r"\[(\d+)\]\s+([A-Za-z][A-Za-z0-9 ]*?)\s*(?:,|\.|$)", text):
                interrupts.append((match.group(2).upper().replace(" ", "_"), int(match.group(1))))
            break
    return registers, interrupts


def field_mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def render_header(registers, interrupts):
    out = []
    out.append("/* Generated by sw/gen_regs.py from doc/interface.rst (section Registers). */")
    out.append("/* Do not edit. Field masks are in place, offsets are byte addresses. */")
    out.append("#ifndef TCT_REGS_H")
    out.append("#define TCT_REGS_H")
    out.append("")
    for register in registers:
        name = register.name
        params = register.params
        if params:
            signature = f"TCT_REG_{name}({', '.join(params)})"
            terms = " + ".join(f"0x{step:X}u * ({letter})" for step, letter in register.terms)
            value = f"(0x{register.base:04X}u + {terms})"
        else:
            signature = f"TCT_REG_{name}"
            value = f"0x{register.base:04X}u"
        out.append(f"/* {name}, {register.access} */")
        out.append(f"#define {signature} {value}")
        if register.list_stride:
            out.append(f"#define TCT_{name}_COUNT {register.list_stride}u")
        reset = parse_number(register.reset_text)
        if reset is not None:
            out.append(f"#define TCT_{name}_RESET 0x{reset:X}u")
        for field, msb, lsb in register.fields:
            prefix = f"TCT_{name}_{field}" if field else f"TCT_{name}"
            out.append(f"#define {prefix}_SHIFT {lsb}u")
            out.append(f"#define {prefix}_MASK 0x{field_mask(msb, lsb):08X}u")
        for index_name, value in register.indices:
            out.append(f"#define TCT_{name}_{index_name} {value}u")
        out.append("")
    out.append("/* Interrupt status and mask bits */")
    for name, bit in interrupts:
        out.append(f"#define TCT_IRQ_{name} (1u << {bit})")
    out.append("")
    out.append("#endif")

    # Refuse a header in which two macros share a name
    names = [line.split()[1].split("(")[0] for line in out if line.startswith("#define")]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        raise ValueError(f"macro names repeated: {', '.join(repeated)}")
    return "\n".join(out) + "\n"


def read_package(path):
    text = path.read_text(encoding="utf-8")
    addresses = {}
    for match in re.finditer(
        r"localparam\s+logic\s*\[[^\]]*\]\s*((?:REG|MON)_\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+)\s*;", text
    ):
        addresses[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    strides = {}
    for match in re.finditer(r"localparam\s+int\s+(\w+_STRIDE)\s*=\s*'h([0-9A-Fa-f]+)\s*;", text):
        strides[match.group(1)] = int(match.group(2), 16)
    return addresses, strides


def check_package(registers, addresses, strides):
    """Return a list of differences between the package and the document."""
    by_name = {register.name: register for register in registers}
    problems = []
    covered = set()
    for constant, value in sorted(addresses.items()):
        kind, _, rest = constant.partition("_")
        if kind == "MON":
            if not rest.endswith("_BASE") or rest[: -len("_BASE")] not in MONITOR_BASES:
                problems.append(f"{constant}: no counter block of that name in the document")
                continue
            target = by_name.get(MONITOR_BASES[rest[: -len("_BASE")]])
            group = [target] if target else []
        elif rest in by_name:
            group = [by_name[rest]]
        elif rest.endswith("_BASE"):
            stem = rest[: -len("_BASE")]
            group = [r for r in registers if r.name == stem or r.name.startswith(stem + "_")]
        else:
            group = []
        if not group:
            problems.append(f"{constant}: no register of that name in the document")
            continue
        expected = min(register.base for register in group)
        covered.update(register.name for register in group)
        if expected != value:
            problems.append(f"{constant}: package 0x{value:04X}, document 0x{expected:04X}")
        else:
            print(f"gen_regs: {constant} = 0x{value:04X} matches")

    for constant, (register_name, letter) in STRIDES.items():
        register = by_name.get(register_name)
        step = register.stride(letter) if register else None
        if constant not in strides:
            problems.append(f"{constant}: missing in the package")
        elif step != strides[constant]:
            problems.append(f"{constant}: package 0x{strides[constant]:X}, document {step}")
        else:
            print(f"gen_regs: {constant} = 0x{step:X} matches")

    for register in registers:
        if register.base < 0x8000 and register.name not in covered:
            problems.append(f"{register.name}: no package constant for 0x{register.base:04X}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="compare the header and the package with the document")
    args = parser.parse_args()

    registers, interrupts = parse_document(DOC)
    print(f"gen_regs: {len(registers)} registers and {len(interrupts)} interrupt bits "
          f"in {DOC.relative_to(ROOT)}")
    header = render_header(registers, interrupts)

    if not args.check:
        HEADER.write_text(header, encoding="utf-8")
        print(f"gen_regs: wrote {HEADER.relative_to(ROOT)}")
        return 0

    failures = 0
    if not HEADER.exists():
        print(f"gen_regs: {HEADER.relative_to(ROOT)} is missing")
        failures += 1
    else:
        committed = HEADER.read_text(encoding="utf-8")
        if committed != header:
            diff = difflib.unified_diff(committed.splitlines(), header.splitlines(),
                                        "committed", "generated", lineterm="")
            print("\n".join(diff))
            print(f"gen_regs: {HEADER.relative_to(ROOT)} differs from the document")
            failures += 1
        else:
            print(f"gen_regs: {HEADER.relative_to(ROOT)} matches the document")

    addresses, strides = read_package(PACKAGE)
    problems = check_package(registers, addresses, strides)
    for problem in problems:
        print(f"gen_regs: {problem}")
    failures += len(problems)

    print(f"gen_regs: {'passed' if failures == 0 else f'{failures} differences'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
