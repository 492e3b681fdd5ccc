#!/usr/bin/env python3
"""Write the SV register package, the C header and the register table of the
documentation from rtl/regs/hyd_regs.csv.

Run from anywhere: python3 rtl/regs/gen_regs.py [--check]
With --check nothing is written, and the exit code says whether the files in
the tree match the table.
"""

import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = "rtl/regs/hyd_regs.csv"
SCRIPT = "rtl/regs/gen_regs.py"
SV_OUT = "rtl/regs/hyd_regs_pkg.sv"
C_OUT = "sw/hyd_regs.h"
RST_OUT = "doc/regmap.rst"

ACCESS = ("RW", "RO", "W1C", "WO", "WC")
ACCESS_TEXT = {
    "RW": "read and write",
    "RO": "read only, a write to a register with only RO fields is rejected",
    "W1C": "writing 1 clears the bit, writing 0 leaves it",
    "WO": "write only, reads as 0",
    "WC": "any write clears the whole field, whatever PSTRB holds",
}

# Build-dependent reset values, as SV expressions of a hyd_cfg_t named cfg
SYMBOLS = {
    "slices": "cfg.NumSlices",
    "req_ports": "cfg.NumReqPorts",
    "mem_ports": "cfg.NumMemPorts",
    "ways": "cfg.NumWays",
    "sets": "cfg.SetsPerSlice",
    "lines": "cfg.NumSlices * cfg.SetsPerSlice * cfg.NumWays",
}


class Field:
    def __init__(self, row, line):
        self.name = row["field"].strip()
        bits = row["bits"].strip()
        if ":" in bits:
            msb, lsb = (int(x) for x in bits.split(":"))
        else:
            msb = lsb = int(bits)
        if not 0 <= lsb <= msb <= 31:
            fail(line, f"bad bit range {bits}")
        self.msb, self.lsb = msb, lsb
        self.width = msb - lsb + 1
        self.access = row["access"].strip()
        if self.access not in ACCESS:
            fail(line, f"unknown access {self.access}")
        self.reset = parse_reset(row["reset"], line, self.width)
        first = row["reset_first"].strip()
        self.reset_first = parse_reset(first, line, self.width) if first else None
        self.values = []
        for item in row["values"].split():
            key, value = item.split("=")
            self.values.append((key, int(value, 0)))
        self.description = row["description"].strip()

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


class Register:
    def __init__(self, row, line):
        self.group = row["group"].strip()
        self.name = row["register"].strip()
        self.offset = int(row["offset"], 0)
        self.count = int(row["count"], 0)
        self.stride = int(row["stride"], 0)
        if self.offset % 4 or self.stride % 4 or self.stride & (self.stride - 1):
            fail(line, "offsets and strides must be word aligned, strides powers of two")
        if self.offset + (self.count - 1) * self.stride > 0xFFC:
            fail(line, "register array leaves the 12-bit address space")
        self.fields = []

    def addresses(self):
        return [self.offset + n * self.stride for n in range(self.count)]


def fail(line, text):
    sys.exit(f"{TABLE}:{line}: {text}")


def parse_reset(text, line, width):
    text = text.strip()
    if text in SYMBOLS:
        return text
    value = int(text, 0)
    if value >> width:
        fail(line, f"reset {text} does not fit {width} bits")
    return value


def camel(name):
    return "".join(part.capitalize() for part in name.lower().split("_"))


def read_table():
    registers = []
    by_name = {}
    with open(ROOT / TABLE, newline="") as handle:
        for line, row in enumerate(csv.DictReader(handle), start=2):
            name = row["register"].strip()
            if name not in by_name:
                by_name[name] = Register(row, line)
                registers.append(by_name[name])
            reg = by_name[name]
            if (int(row["offset"], 0), int(row["count"], 0), int(row["stride"], 0)) != (
                reg.offset,
                reg.count,
                reg.stride,
            ):
                fail(line, f"{name} rows disagree on offset, count or stride")
            field = Field(row, line)
            for other in reg.fields:
                if other.mask & field.mask:
                    fail(line, f"{name}.{field.name} overlaps {other.name}")
            reg.fields.append(field)
    used = {}
    for reg in registers:
        for address in reg.addresses():
            if address in used:
                sys.exit(f"{TABLE}: {reg.name} and {used[address]} share 0x{address:03x}")
            used[address] = reg.name
    return registers


def read_builds():
    text = (ROOT / "rtl/common/hyd_pkg.sv").read_text()
    builds = {}
    for build, label in (("HydArrayCfg", "array"), ("HydEdgeCfg", "edge")):
        body = re.search(build + r"\s*=\s*'\{(.*?)\};", text, re.S).group(1)
        cfg = {k: int(v) for k, v in re.findall(r"(\w+)\s*:\s*(\d+)", body)}
        builds[label] = {
            "slices": cfg["NumSlices"],
            "req_ports": cfg["NumReqPorts"],
            "mem_ports": cfg["NumMemPorts"],
            "ways": cfg["NumWays"],
            "sets": cfg["SetsPerSlice"],
            "lines": cfg["NumSlices"] * cfg["SetsPerSlice"] * cfg["NumWays"],
        }
    return builds


def header_line(comment):
    return f"{comment} Generated by {SCRIPT} from {TABLE}. Do not edit."


# SystemVerilog package
def write_sv(registers):
    out = [header_line("//"), "package hyd_regs_pkg;", ""]
    out.append("  localparam int unsigned RegAddrWidth = 12;")
    out.append("  localparam int unsigned RegDataWidth = 32;")
    out.append("")
    functions = []
    for reg in registers:
        base = camel(reg.name)
        out.append(f"  // {reg.name}")
        out.append(f"  localparam logic [RegAddrWidth-1:0] {base}Offset = 12'h{reg.offset:03x};")
        out.append(f"  localparam int unsigned {base}Count = {reg.count};")
        out.append(f"  localparam int unsigned {base}Stride = {reg.stride};")
        writable = any(f.access != "RO" for f in reg.fields)
        out.append(f"  localparam bit {base}Writable = 1'b{int(writable)};")
        for access in ACCESS:
            mask = sum(f.mask for f in reg.fields if f.access == access)
            if mask:
                out.append(
                    f"  localparam logic [RegDataWidth-1:0] {base}{camel(access)}Mask = 32'h{mask:08x};"
                )
        if all(isinstance(f.reset, int) for f in reg.fields):
            word = sum(f.reset << f.lsb for f in reg.fields)
            out.append(f"  localparam logic [RegDataWidth-1:0] {base}Reset = 32'h{word:08x};")
        for field in reg.fields:
            name = base + camel(field.name)
            out.append(f"  localparam int unsigned {name}Lsb = {field.lsb};")
            out.append(f"  localparam int unsigned {name}Width = {field.width};")
            for suffix, reset in (("Reset", field.reset), ("ResetFirst", field.reset_first)):
                if isinstance(reset, int):
                    out.append(
                        f"  localparam logic [{name}Width-1:0] {name}{suffix} = "
                        f"{field.width}'h{reset:x};"
                    )
                elif reset is not None:
                    function = f"{reg.name.lower()}_{field.name.lower()}_{suffix.lower()}"
                    if suffix == "ResetFirst":
                        function = function.replace("resetfirst", "reset_first")
                    functions += [
                        f"  function automatic logic [{name}Width-1:0] {function}(",
                        "      hyd_pkg::hyd_cfg_t cfg);",
                        f"    return {name}Width'({SYMBOLS[reset]});",
                        "  endfunction",
                        "",
                    ]
            for key, value in field.values:
                out.append(
                    f"  localparam logic [{name}Width-1:0] {name}{camel(key)} = "
                    f"{field.width}'d{value};"
                )
        out.append("")
    out += map_tables(registers)
    if functions:
        out.append("  // Build-dependent reset values")
        out += functions
    out.append("endpackage")
    return "\n".join(out) + "\n"


def sv_list(items):
    lines, line = [], "      "
    for item in items:
        if len(line) + len(item) + 2 > 100:
            lines.append(line.rstrip())
            line = "      "
        line += item + ", "
    lines.append(line.rstrip().rstrip(","))
    return lines


# Registers in map order, for the decoder of the register block
def map_tables(registers):
    out = ["  // Every register in map order", f"  localparam int unsigned NumRegs = {len(registers)};"]
    tables = (
        ("logic [RegAddrWidth-1:0]", "RegOffsets", [f"12'h{r.offset:03x}" for r in registers]),
        ("int unsigned", "RegCounts", [str(r.count) for r in registers]),
        ("int unsigned", "RegStrideLog2", [str(r.stride.bit_length() - 1) for r in registers]),
        (
            "bit",
            "RegWritable",
            [f"1'b{int(any(f.access != 'RO' for f in r.fields))}" for r in registers],
        ),
    )
    for kind, name, items in tables:
        out.append(f"  localparam {kind} {name}[NumRegs] = '{{")
        out += sv_list(items)
        out.append("  };")
    out.append("")
    return out


# C header
def write_c(registers):
    out = [
        f"/* Generated by {SCRIPT} from {TABLE}. Do not edit. */",
        "#ifndef HYD_REGS_H",
        "#define HYD_REGS_H",
        "",
        "/* Byte offsets on the APB port, 32-bit registers */",
        "",
    ]
    for reg in registers:
        base = "HYD_" + reg.name
        out.append(f"/* {reg.name} */")
        out.append(f"#define {base}_OFFSET 0x{reg.offset:03x}u")
        if reg.count > 1:
            out.append(f"#define {base}_COUNT {reg.count}u")
            out.append(f"#define {base}_STRIDE 0x{reg.stride:x}u")
            out.append(f"#define {base}(n) ({base}_OFFSET + (unsigned)(n) * {base}_STRIDE)")
        else:
            out.append(f"#define {base} {base}_OFFSET")
        for field in reg.fields:
            name = f"{base}_{field.name}"
            out.append(f"#define {name}_SHIFT {field.lsb}u")
            out.append(f"#define {name}_MASK 0x{field.mask:08x}u")
            if isinstance(field.reset, int):
                out.append(f"#define {name}_RESET 0x{field.reset:x}u")
            for key, value in field.values:
                out.append(f"#define {name}_{key} {value}u")
        out.append("")
    out += [
        "/* Field helpers */",
        "#define HYD_FIELD_GET(reg, field, value) \\",
        "  (((value) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)",
        "#define HYD_FIELD_SET(reg, field, value) \\",
        "  (((unsigned)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)",
        "",
        "#endif /* HYD_REGS_H */",
    ]
    return "\n".join(out) + "\n"


# reStructuredText tables
def reset_text(reset, builds):
    if isinstance(reset, int):
        return f"0x{reset:x}" if reset > 9 else str(reset)
    values = {label: f"{cfg[reset]:,}" for label, cfg in builds.items()}
    if len(set(values.values())) == 1:
        return values["array"]
    return ", ".join(f"{v} ({k})" for k, v in values.items())


def offset_text(reg):
    if reg.count == 1:
        return f"0x{reg.offset:03x}"
    return f"0x{reg.offset:03x} + 0x{reg.stride:x} n"


def write_rst(registers, builds):
    out = [
        header_line(".."),
        "",
        "Every register is 32 bits wide at a byte offset on the APB port. Register",
        "names ending in n are arrays, indexed as the offset column shows. Bits that no",
        "field names read as 0 and ignore writes. The access types are:",
        "",
    ]
    for access in ACCESS:
        out.append(f"* {access}: {ACCESS_TEXT[access]}.")
    out.append("")
    groups = []
    for reg in registers:
        if reg.group not in groups:
            groups.append(reg.group)
    for group in groups:
        out += [
            f".. list-table:: {group}",
            "   :header-rows: 1",
            "   :widths: 14 18 14 6 12 36",
            "",
            "   * - Offset",
            "     - Register",
            "     - Field",
            "     - Access",
            "     - Reset",
            "     - Effect",
        ]
        for reg in (r for r in registers if r.group == group):
            name = reg.name + (f" n (n = 0 to {reg.count - 1})" if reg.count > 1 else "")
            first = True
            for field in sorted(reg.fields, key=lambda f: -f.lsb):
                bits = f"{field.msb}:{field.lsb}" if field.msb != field.lsb else f"{field.lsb}"
                reset = reset_text(field.reset, builds)
                if field.reset_first is not None:
                    reset = f"{reset_text(field.reset_first, builds)} for n = 0, else {reset}"
                effect = field.description
                if field.values and not any(k in ("MIN", "MAX") for k, _ in field.values):
                    effect += " Values: " + ", ".join(f"{k} = {v}" for k, v in field.values) + "."
                out += [
                    f"   * - {offset_text(reg) if first else ''}".rstrip(),
                    f"     - {name if first else ''}".rstrip(),
                    f"     - {field.name} [{bits}]",
                    f"     - {field.access}",
                    f"     - {reset}",
                    f"     - {effect}",
                ]
                first = False
        out.append("")
    return "\n".join(out).rstrip("\n") + "\n"


def main():
    check = "--check" in sys.argv[1:]
    registers = read_table()
    builds = read_builds()
    outputs = {
        SV_OUT: write_sv(registers),
        C_OUT: write_c(registers),
        RST_OUT: write_rst(registers, builds),
    }
    stale = []
    for path, text in outputs.items():
        target = ROOT / path
        if check:
            if not target.exists() or target.read_text() != text:
                stale.append(path)
        else:
            target.parent.mkdir(parents=True, exist_ok=True)
            target.write_text(text)
    if stale:
        sys.exit("out of date: " + ", ".join(stale))


if __name__ == "__main__":
    main()
