#!/usr/bin/env python3
"""Register header and reference generator."""

import argparse
import csv
import pathlib
import re
import sys

HEADER = ["offset", "register", "field", "bits", "access", "reset", "description"]
ACCESS = {"RW", "RO", "W1C", "W1S", "WO"}
WORD_BYTES = 4
BLOCK_BYTES = 0x1000
ARRAY_RE = re.compile(r"^([A-Za-z][A-Za-z0-9_]*)\[(\d+)\]$")
NAME_RE = re.compile(r"^[A-Za-z][A-Za-z0-9_]*$")
BLOCK_RE = re.compile(r"CSR_BLK_([A-Z0-9_]+)\s*=\s*4'h([0-9A-Fa-f])")

BLOCK_TITLES = {
    "CTRL": "Control",
    "REASM": "Reassembly",
    "BUFMGR": "Buffer manager",
    "MEMPORT": "Memory port",
    "ROUTE": "Route lookup",
    "EXACT": "Exact match",
    "GFILTER": "General filter",
    "RESOLVE": "Resolution and replication",
    "QM": "Queue manager",
    "LINESCHED": "Line scheduler",
    "FABSCHED": "Fabric scheduler",
    "OSEG": "Output segmentation",
    "STATS": "Statistics",
}


class RegError(Exception):
    pass


class Field:
    def __init__(self, name, msb, lsb, access, reset, description):
        self.name = name
        self.msb = msb
        self.lsb = lsb
        self.access = access
        self.reset = reset
        self.description = description

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


class Register:
    def __init__(self, name, offset, count):
        self.name = name
        self.offset = offset
        self.count = count
        self.fields = []

    @property
    def reset(self):
        value = 0
        for field in self.fields:
            value |= field.reset << field.lsb
        return value

    def mask_of(self, accesses):
        value = 0
        for field in self.fields:
            if field.access in accesses:
                value |= field.mask
        return value


class Block:
    def __init__(self, name, base, path):
        self.name = name
        self.base = base
        self.path = path
        self.registers = []


def parse_int(text, where):
    try:
        return int(text, 16 if text.lower().startswith("0x") else 10)
    except ValueError:
        raise RegError(f"{where}: '{text}' is not a number") from None


def read_block_bases(package):
    bases = {}
    for match in BLOCK_RE.finditer(package.read_text()):
        bases[match.group(1)] = int(match.group(2), 16) * BLOCK_BYTES
    if not bases:
        raise RegError(f"{package}: no CSR_BLK_ constants found")
    return bases


def read_block(path, bases):
    name = path.stem.upper()
    if name not in bases:
        raise RegError(f"{path}: no CSR_BLK_{name} in the package")
    block = Block(name, bases[name], path)
    by_offset = {}
    with path.open(newline="") as handle:
        rows = list(csv.reader(handle))
    if not rows or [cell.strip() for cell in rows[0]] != HEADER:
        raise RegError(f"{path}:1: header must be {','.join(HEADER)}")
    for line, row in enumerate(rows[1:], start=2):
        where = f"{path}:{line}"
        if not any(cell.strip() for cell in row):
            continue
        if len(row) != len(HEADER):
            raise RegError(f"{where}: expected {len(HEADER)} columns, found {len(row)}")
        offset_text, reg_text, field_name, bits, access, reset_text, description = (
            cell.strip() for cell in row
        )
        offset = parse_int(offset_text, where)
        if offset % WORD_BYTES or offset >= BLOCK_BYTES:
            raise RegError(f"{where}: offset {offset_text} is not a word inside the block")
        count = 1
        array = ARRAY_RE.match(reg_text)
        if array:
            reg_name, count = array.group(1), int(array.group(2))
            if count < 1:
                raise RegError(f"{where}: array {reg_text} is empty")
        else:
            reg_name = reg_text
        if not NAME_RE.match(reg_name) or not NAME_RE.match(field_name):
            raise RegError(f"{where}: names must be identifiers")
        if offset + count * WORD_BYTES > BLOCK_BYTES:
            raise RegError(f"{where}: {reg_text} runs past the block")
        bit_match = re.match(r"^(\d+):(\d+)$", bits)
        if not bit_match:
            raise RegError(f"{where}: bits '{bits}' must be msb:lsb")
        msb, lsb = int(bit_match.group(1)), int(bit_match.group(2))
        if msb < lsb or msb > 31:
            raise RegError(f"{where}: bits {bits} out of range")
        if access not in ACCESS:
            raise RegError(f"{where}: access '{access}' is not one of {sorted(ACCESS)}")
        reset = parse_int(reset_text, where)
        if reset >> (msb - lsb + 1):
            raise RegError(f"{where}: reset {reset_text} does not fit {bits}")
        register = by_offset.get(offset)
        if register is None:
            register = Register(reg_name, offset, count)
            by_offset[offset] = register
            block.registers.append(register)
        elif register.name != reg_name or register.count != count:
            raise RegError(f"{where}: offset {offset_text} already holds {register.name}")
        field = Field(field_name, msb, lsb, access, reset, description)
        for other in register.fields:
            if other.name.upper() == field.name.upper():
                raise RegError(f"{where}: field {field_name} repeated in {reg_name}")
            if other.mask & field.mask:
                raise RegError(f"{where}: {reg_name}.{field_name} overlaps {other.name}")
        register.fields.append(field)
    check_overlaps(block)
    block.registers.sort(key=lambda register: register.offset)
    for register in block.registers:
        register.fields.sort(key=lambda field: field.lsb)
    return block


COUNTER_HEADER = ["index", "count", "counter", "bytes", "description"]
COUNTER_BYTES = {"NONE": 0, "LEN": 1, "SENT": 2, "RECEIVED": 3}
STAT_INDEX_END = 0x800
STATS_PKG_RE = re.compile(r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]*\])\s+"
                          r"(STAT_EVT_BASE|EVT_[A-Z0-9_]+)\s*=\s*(?:\d+'h)?([0-9A-Fa-f]+)\s*;")


class Counter:
    def __init__(self, name, index, count, kind, description):
        self.name = name
        self.index = index
        self.count = count
        self.kind = kind
        self.description = description


def read_unit_events(package):
    """Event numbers of the unit counters and their base index, from the statistics package."""
    events = {}
    base = None
    for name, value in STATS_PKG_RE.findall(package.read_text()):
        if name == "STAT_EVT_BASE":
            base = int(value, 16)
        else:
            events[name[len("EVT_"):]] = int(value, 10)
    if base is None:
        raise RegError(f"{package}: no STAT_EVT_BASE")
    return base, events


def read_counters(path, package):
    """The statistics counter map, checked against the event numbers of the RTL."""
    base, events = read_unit_events(package)
    counters = []
    taken = {}
    with path.open(newline="") as handle:
        rows = list(csv.reader(handle))
    if not rows or rows[0] != COUNTER_HEADER:
        raise RegError(f"{path}: the header must be {','.join(COUNTER_HEADER)}")
    for number, row in enumerate(rows[1:], start=2):
        where = f"{path}:{number}"
        if len(row) != len(COUNTER_HEADER):
            raise RegError(f"{where}: {len(row)} columns, expected {len(COUNTER_HEADER)}")
        index = parse_int(row[0], where)
        count = parse_int(row[1], where)
        name = row[2]
        kind = row[3]
        if not NAME_RE.match(name) or count < 1:
            raise RegError(f"{where}: bad counter name or count")
        if kind not in COUNTER_BYTES:
            raise RegError(f"{where}: bytes must be one of {', '.join(COUNTER_BYTES)}")
        if index + count > STAT_INDEX_END:
            raise RegError(f"{where}: {name} runs past the counter map")
        for word in range(index, index + count):
            if word in taken:
                raise RegError(f"{where}: {name} overlaps {taken[word]} at 0x{word:03X}")
            taken[word] = name
        if base <= index < base + 0x80:
            if name not in events:
                raise RegError(f"{where}: the statistics package has no EVT_{name}")
            if base + events[name] != index:
                raise RegError(f"{where}: EVT_{name} places {name} at 0x{base + events[name]:03X}")
        counters.append(Counter(name, index, count, kind, row[4]))
    missing = sorted(set(events) - {counter.name for counter in counters})
    if missing:
        raise RegError(f"{path}: no row for the unit counters {', '.join(missing)}")
    return counters


def check_overlaps(block):
    words = {}
    names = set()
    for register in block.registers:
        if register.name.upper() in names:
            raise RegError(f"{block.path}: register {register.name} appears at two offsets")
        names.add(register.name.upper())
        for index in range(register.count):
            word = register.offset + index * WORD_BYTES
            if word in words:
                raise RegError(
                    f"{block.path}: {register.name} at 0x{word:03X} overlaps {words[word]}"
                )
            words[word] = register.name


def register_names(register):
    if register.count == 1:
        return [(register.name, register.offset)]
    return [
        (f"{register.name}{index}", register.offset + index * WORD_BYTES)
        for index in range(register.count)
    ]


def banner_lines(sources):
    lines = [f"Generated by sw/gen_regs.py from {', '.join(sources)}.", "Do not edit."]
    return lines


def write_header(blocks, counters, path, sources):
    out = ["/*"]
    out += [f" * {line}" for line in banner_lines(sources)]
    out += [" */", "", "#ifndef MZP_REGS_H", "#define MZP_REGS_H", ""]
    out.append("/* Block base addresses */")
    for block in blocks:
        out.append(f"#define MZP_{block.name}_BASE 0x{block.base:04X}u")
    for block in blocks:
        out += ["", f"/* {BLOCK_TITLES.get(block.name, block.name)} */"]
        for register in block.registers:
            prefix = f"MZP_{block.name}_{register.name.upper()}"
            if register.count == 1:
                out.append(f"#define {prefix} 0x{register.offset:03X}u")
            else:
                out.append(
                    f"#define {prefix}(n) (0x{register.offset:03X}u + {WORD_BYTES}u * (n))"
                )
                out.append(f"#define {prefix}_COUNT {register.count}u")
            out.append(f"#define {prefix}_RESET 0x{register.reset:08X}u")
            for field in register.fields:
                out.append(f"#define {prefix}_{field.name.upper()}_SHIFT {field.lsb}u")
                out.append(f"#define {prefix}_{field.name.upper()}_MASK 0x{field.mask:08X}u")
    out += ["", "/* Statistics counter map: each pair's index, and what its byte count holds */"]
    for kind, value in COUNTER_BYTES.items():
        out.append(f"#define MZP_STAT_BYTES_{kind} {value}u")
    for counter in counters:
        prefix = f"MZP_STAT_{counter.name}"
        if counter.count == 1:
            out.append(f"#define {prefix} 0x{counter.index:03X}u")
        else:
            out.append(f"#define {prefix}(n) (0x{counter.index:03X}u + (n))")
            out.append(f"#define {prefix}_COUNT {counter.count}u")
        out.append(f"#define {prefix}_BYTES MZP_STAT_BYTES_{counter.kind}")
    out += ["", "#endif", ""]
    seen = set()
    for line in out:
        if line.startswith("#define "):
            macro = line.split()[1].split("(")[0]
            if macro in seen:
                raise RegError(f"two registers or fields give the macro {macro}")
            seen.add(macro)
    path.write_text("\n".join(out))


def rst_table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        for index, cell in enumerate(row):
            marker = "   * - " if index == 0 else "     - "
            lines.append((marker + str(cell)).rstrip())
    return lines


def write_rst(blocks, path, sources):
    out = [".."]
    out += [f"   {line}" for line in banner_lines(sources)]
    out += ["", "Register reference", "~~~~~~~~~~~~~~~~~~", ""]
    out.append(
        "Every register is listed below at its address. Bits that no field names read as "
        "zero and ignore writes, and fields of access WO read as zero. A register written "
        "NAME[N] is an array of N words, where word n is at the given address plus 4n."
    )
    for block in blocks:
        title = f"{BLOCK_TITLES.get(block.name, block.name)} (0x{block.base:04X})"
        out += ["", title, "^" * len(title), ""]
        rows = []
        for register in block.registers:
            reg_text = register.name if register.count == 1 else f"{register.name}[{register.count}]"
            for index, field in enumerate(register.fields):
                address = f"``0x{block.base + register.offset:04X}``" if index == 0 else ""
                name = f"``{reg_text}``" if index == 0 else ""
                bits = str(field.msb) if field.msb == field.lsb else f"{field.msb}:{field.lsb}"
                rows.append(
                    [
                        address,
                        name,
                        f"``{field.name}``",
                        bits,
                        field.access,
                        f"0x{field.reset:X}",
                        field.description,
                    ]
                )
        out += rst_table(
            ["Address", "Register", "Field", "Bits", "Access", "Reset", "Meaning"], rows
        )
    out.append("")
    path.write_text("\n".join(out))


def write_sv_table(block, path, sources):
    entries = []
    for register in block.registers:
        for name, offset in register_names(register):
            entries.append((name, offset, register))
    count = len(entries)
    out = ["//"]
    out += [f"// {line}" for line in banner_lines(sources)]
    out += ["", f"localparam int unsigned {block.name}_REG_COUNT = {count};", ""]

    def array(kind, width, values):
        lines = [
            f"localparam logic [{width - 1}:0] {block.name}_REG_{kind} [{block.name}_REG_COUNT] = '{{"
        ]
        for index, value in enumerate(values):
            comma = "," if index + 1 < count else ""
            lines.append(f"    {width}'h{value:0{(width + 3) // 4}X}{comma}")
        lines += ["};", ""]
        return lines

    out += array("OFFSET", 16, [block.base + offset for _, offset, _ in entries])
    out += array("RESET", 32, [register.reset for _, _, register in entries])
    out += array("RW", 32, [register.mask_of({"RW"}) for _, _, register in entries])
    out += array("RO", 32, [register.mask_of({"RO"}) for _, _, register in entries])
    out += array("W1C", 32, [register.mask_of({"W1C"}) for _, _, register in entries])
    out += array("W1S", 32, [register.mask_of({"W1S"}) for _, _, register in entries])
    out += array("WO", 32, [register.mask_of({"WO"}) for _, _, register in entries])
    out.append(f"function automatic string {block.name.lower()}_reg_name(int unsigned index);")
    out.append("  case (index)")
    for index, (name, _, _) in enumerate(entries):
        out.append(f'    {index}: return "{name}";')
    out += ['    default: return "?";', "  endcase", "endfunction", ""]
    path.write_text("\n".join(out))


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=pathlib.Path, default=root)
    args = parser.parse_args()
    root = args.root

    try:
        bases = read_block_bases(root / "rtl" / "mzp_pkg.sv")
        paths = sorted((root / "doc" / "regs").glob("*.csv"))
        if not paths:
            raise RegError("no register descriptions in doc/regs")
        blocks = []
        for path in paths:
            print(f"gen_regs: reading {path.relative_to(root)}", flush=True)
            blocks.append(read_block(path, bases))
        blocks.sort(key=lambda block: block.base)
        counter_path = root / "doc" / "regs" / "counters" / "stats.csv"
        print(f"gen_regs: reading {counter_path.relative_to(root)}", flush=True)
        counters = read_counters(counter_path, root / "rtl" / "ctrl" / "mzp_stats_pkg.sv")
        for first, second in zip(blocks, blocks[1:]):
            if first.base == second.base:
                raise RegError(f"{first.path} and {second.path} share base 0x{first.base:04X}")
    except RegError as error:
        print(f"gen_regs: error: {error}", file=sys.stderr)
        return 1

    sources = ["doc/regs/*.csv"]
    header_sources = sources + ["doc/regs/counters/stats.csv"]
    outputs = [
        (
            root / "sw" / "mzp_regs.h",
            lambda path: write_header(blocks, counters, path, header_sources),
        ),
        (root / "doc" / "registers.rst", lambda path: write_rst(blocks, path, sources)),
    ]
    for block in blocks:
        if block.name == "CTRL":
            table = root / "dv" / "ctrl" / "ctrl_reg_table.svh"
            outputs.append(
                (table, lambda path, block=block: write_sv_table(block, path, ["doc/regs/ctrl.csv"]))
            )
    for path, writer in outputs:
        try:
            writer(path)
        except RegError as error:
            print(f"gen_regs: error: {error}", file=sys.stderr)
            return 1
        print(f"gen_regs: wrote {path.relative_to(root)}")
    total = sum(len(block.registers) for block in blocks)
    print(f"gen_regs: {len(blocks)} blocks, {total} registers, no overlaps")
    print(f"gen_regs: {len(counters)} statistics counter groups, matching the event numbers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
