#!/usr/bin/env python3
"""Check that every triplicated register of the RTL keeps three flip-flops per bit in a netlist."""

import argparse
import re
import sys

FLOP_CELL = re.compile(r"^sg13g2_s?df")
PASS_CELL = re.compile(r"^sg13g2_(inv|buf)_")
OUTPUT_PINS = {"Q", "Q_N", "X", "Y", "Z", "GCLK", "L_HI", "L_LO"}
COPY_MODULE = re.compile(r"^mlg_tmr_copy")
COPY_INSTANCE = re.compile(r"^(.*)\.u_copy([012])$")

DECLARATION = re.compile(r"^(input|output|inout|wire|reg|supply0|supply1)\b\s*(\[(\d+):(\d+)\])?\s*(.*)$", re.S)
INSTANCE = re.compile(r"^([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)$", re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")


class Module:
    def __init__(self, name):
        self.name = name
        self.widths = {}
        self.instances = []


def strip_name(name):
    return name[1:] if name.startswith("\\") else name


def parse(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)

    modules = {}
    unparsed = []
    for chunk in re.split(r"\bendmodule\b", text):
        if not chunk.strip():
            continue
        statements = [s.strip() for s in chunk.split(";")]
        header = re.match(r"^module\s+(\\\S+|[\w$]+)", statements[0])
        if not header:
            unparsed.append(statements[0][:80])
            continue
        module = Module(strip_name(header.group(1)))
        modules[module.name] = module
        for statement in statements[1:]:
            if not statement:
                continue
            declared = DECLARATION.match(statement)
            if declared:
                width = 1 if declared.group(2) is None else abs(int(declared.group(3)) - int(declared.group(4))) + 1
                for name in declared.group(5).split(","):
                    module.widths[strip_name(name.strip())] = width
                continue
            if statement.startswith("assign "):
                continue
            instance = INSTANCE.match(statement)
            if instance:
                pins = {pin: net for pin, net in CONNECTION.findall(instance.group(3))}
                module.instances.append((instance.group(1), strip_name(instance.group(2)), pins))
                continue
            unparsed.append(statement[:80])
    return modules, unparsed


def copy_bits(module):
    """Flip-flops of one copy, and the bits of copy_q that a flip-flop holds."""
    width = module.widths.get("copy_q", 0)
    drivers = {}
    flops = 0
    for cell, name, pins in module.instances:
        if FLOP_CELL.match(cell):
            flops += 1
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                drivers[net] = (cell, pins)
    held = 0
    for bit in range(width):
        net = "copy_q" if width == 1 and "copy_q" in drivers else "copy_q[%d]" % bit
        for _ in range(4):
            driver = drivers.get(net)
            if driver is None:
                break
            cell, pins = driver
            if FLOP_CELL.match(cell):
                held += 1
                break
            if not PASS_CELL.match(cell):
                break
            net = pins.get("A", "")
    return width, flops, held


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl-list", required=True, help="simulator log with one TMR_REG line per register")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    failures = []

    # Registers of the RTL
    expected = {}
    with open(args.rtl_list, encoding="utf-8") as handle:
        for line in handle:
            found = re.match(r"^TMR_REG\s+(\S+)\s+(\d+)\s*$", line)
            if found:
                path = found.group(1).split(".", 1)[1]
                path = re.sub(r"\.u_tmr_list$", "", path)
                expected[path] = int(found.group(2))
    if not expected:
        failures.append("no triplicated register listed from the RTL")

    # Copies in the netlist
    modules, unparsed = parse(args.netlist)
    for statement in unparsed[:5]:
        failures.append("unparsed netlist statement: " + statement)
    if args.top not in modules:
        failures.append("top %s not in the netlist" % args.top)
        modules[args.top] = Module(args.top)

    copies = {}
    stack = [(args.top, "")]
    while stack:
        name, prefix = stack.pop()
        for cell, instance, _ in modules[name].instances:
            if cell not in modules:
                continue
            path = prefix + instance
            if COPY_MODULE.match(cell):
                copies[path] = copy_bits(modules[cell])
            else:
                stack.append((cell, path + "."))

    found = {}
    for path, counts in copies.items():
        match = COPY_INSTANCE.match(path)
        if not match:
            failures.append("copy %s is not named u_copy0 to u_copy2" % path)
            continue
        found.setdefault(match.group(1), {})[int(match.group(2))] = counts

    # Compare
    lines = []
    for path in sorted(set(expected) | set(found)):
        width = expected.get(path)
        counts = found.get(path, {})
        flops = [counts[i][2] if i in counts else 0 for i in range(3)]
        if width is None:
            failures.append("%s: copies in the netlist but no such register in the RTL" % path)
            width_text = "?"
        else:
            width_text = str(width)
            short = [i for i in range(3) if i not in counts or counts[i][0] != width or counts[i][2] < width]
            if short:
                failures.append("%s: %d bits, flip-flops per copy %s" % (path, width, "/".join(map(str, flops))))
        lines.append("%s %s %s" % (path, width_text, " ".join(map(str, flops))))

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("register bits flops_copy0 flops_copy1 flops_copy2\n")
        handle.write("\n".join(lines) + "\n")

    bits = sum(expected.values())
    for failure in failures[:40]:
        print("  " + failure)
    if failures:
        print("FAIL netlist-tmr %s: %d problems, %d of %d registers checked (report %s)"
              % (args.top, len(failures), len(found), len(expected), args.report))
        return 1
    print("PASS netlist-tmr %s: %d registers, %d bits, 3 flip-flops per bit in every one (%d flip-flops)"
          % (args.top, len(expected), bits, 3 * bits))
    return 0


if __name__ == "__main__":
    sys.exit(main())
