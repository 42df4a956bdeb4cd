#!/usr/bin/env python3

import argparse
import re
import sys

CELL_LINE = re.compile(r"^\s+((?:DFF|DLL|DHL|SDF)\w*_ASAP7\w*)\s+(\\\S+|\S+)\s+\($")
MODULE_LINE = re.compile(r"^module\s+(\w+)")
INSTANCE_LINE = re.compile(r"^\s+(shr_\w+)\s+(\w+)\s+\($")
OUTPUT_PIN = re.compile(r"^\s+\.(QN|Q)\(")
TOOL_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
BIT_NAME = re.compile(r"^(.*)\[(\d+)\]$")


# NETLIST REGISTERS
# Units are kept as modules and instantiated once, and the cells inside them
# carry the flattened RTL path with the tool's cell suffix.
def read_registers(netlist_path, top):
    registers = {}
    unit_instance = {}
    module = None
    pending = None
    with open(netlist_path) as netlist:
        for line in netlist:
            if line.startswith("module"):
                match = MODULE_LINE.match(line)
                module = match.group(1) if match else None
                continue
            if pending:
                match = OUTPUT_PIN.match(line)
                if match:
                    registers.setdefault(module, []).append((pending, match.group(1)))
                    pending = None
                elif line.strip() == ");":
                    pending = None
                continue
            match = CELL_LINE.match(line)
            if match:
                pending = match.group(2).lstrip("\\")
                continue
            if module == top:
                match = INSTANCE_LINE.match(line)
                if match:
                    unit_instance[match.group(1)] = match.group(2)
    unit_instance[top] = ""
    return registers, unit_instance


# RTL VARIABLES
def read_header(vcd):
    header = []
    variables = {}
    scope = []
    for line in vcd:
        header.append(line)
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var":
            width = int(words[2])
            identifier = words[3]
            name = words[4]
            msb, lsb = width - 1, 0
            if len(words) > 6 and words[5].startswith("["):
                bounds = words[5].strip("[]").split(":")
                msb = int(bounds[0])
                lsb = int(bounds[-1])
            variables[(tuple(scope), name)] = (identifier, width, msb, lsb)
        elif words[0] == "$enddefinitions":
            break
    return header, variables


def new_identifier(index):
    characters = []
    for _ in range(4):
        characters.append(chr(33 + index % 94))
        index //= 94
    return "".join(characters) + "~"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--scope", required=True, help="design scope in the VCD, such as tb/dut")
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--still", help="design signal that must not change in the window")
    arguments = parser.parse_args()

    registers, unit_instance = read_registers(arguments.netlist, arguments.top)
    design_scope = tuple(arguments.scope.split("/"))

    with open(arguments.vcd) as vcd:
        header, variables = read_header(vcd)

        # REGISTER MAP
        # Each RTL variable feeds a list of (character position, new pin id, inverted).
        bit_map = {}
        pins = []
        unmatched = 0
        for module, cells in registers.items():
            if module not in unit_instance:
                unmatched += len(cells)
                continue
            unit = unit_instance[module]
            for cell, pin in cells:
                path = TOOL_SUFFIX.sub("", cell).split(".")
                scope = design_scope + ((unit,) if unit else ()) + tuple(path[:-1])
                leaf = path[-1]
                variable = variables.get((scope, leaf))
                bit = None
                if variable is None:
                    match = BIT_NAME.match(leaf)
                    if match:
                        variable = variables.get((scope, match.group(1)))
                        bit = int(match.group(2))
                        # An array of one word is dumped without its index.
                        if variable is None and match.group(1).endswith("[0]"):
                            variable = variables.get((scope, match.group(1)[:-3]))
                if variable is None:
                    unmatched += 1
                    continue
                identifier, width, msb, lsb = variable
                if bit is None:
                    if width != 1:
                        unmatched += 1
                        continue
                    position = 0
                elif msb >= lsb and lsb <= bit <= msb:
                    position = msb - bit
                elif msb < lsb and msb <= bit <= lsb:
                    position = bit - msb
                else:
                    unmatched += 1
                    continue
                pin_id = new_identifier(len(pins))
                pins.append((unit, cell, pin, pin_id))
                bit_map.setdefault(identifier, []).append((position, width, pin_id, pin == "QN"))

        still_id = None
        if arguments.still:
            still = variables.get((design_scope, arguments.still))
            if still is None:
                print(f"no signal {arguments.still} in the VCD", file=sys.stderr)
                return 1
            still_id = still[0]
        still_values = set()

        # Ports of the design keep their own ids.
        port_ids = {}
        for (scope, name), (identifier, width, msb, lsb) in variables.items():
            if scope == design_scope:
                port_ids[identifier] = (name, width, msb, lsb)

        with open(arguments.out, "w") as out:
            # A timescale spread over several lines is not expected from the simulator.
            timescale = [line for line in header if line.startswith("$timescale")]
            if not timescale or "$end" not in timescale[0]:
                print("no one-line $timescale in the VCD header", file=sys.stderr)
                return 1
            out.write(timescale[0])
            for name in design_scope:
                out.write(f"$scope module {name} $end\n")
            for identifier, (name, width, msb, lsb) in port_ids.items():
                bounds = f" [{msb}:{lsb}]" if width > 1 else ""
                out.write(f"$var wire {width} {identifier} {name}{bounds} $end\n")
            by_unit = {}
            for unit, cell, pin, pin_id in pins:
                by_unit.setdefault(unit, []).append((cell, pin, pin_id))
            for unit, cells in by_unit.items():
                if unit:
                    out.write(f"$scope module {unit} $end\n")
                for cell, pin, pin_id in cells:
                    out.write(f"$scope module {cell} $end\n$var wire 1 {pin_id} {pin} $end\n$upscope $end\n")
                if unit:
                    out.write("$upscope $end\n")
            for _ in design_scope:
                out.write("$upscope $end\n")
            out.write("$enddefinitions $end\n")

            # VALUE CHANGES
            # The window ends at $dumpoff, whose x values would count as transitions.
            last = {}
            write = out.write
            for line in vcd:
                first = line[0]
                if first == "#":
                    write(line)
                    continue
                if first == "$":
                    if line.startswith("$dumpoff"):
                        break
                    continue
                if first in "bB":
                    value, identifier = line[1:].split()
                else:
                    value, identifier = first, line[1:].strip()
                if identifier in port_ids:
                    write(line)
                if identifier == still_id:
                    still_values.add(value)
                targets = bit_map.get(identifier)
                if not targets:
                    continue
                width = targets[0][1]
                if len(value) < width:
                    fill = value[0] if value[0] in "xXzZ" else "0"
                    value = fill * (width - len(value)) + value
                for position, _, pin_id, inverted in targets:
                    character = value[position]
                    if inverted:
                        character = {"0": "1", "1": "0"}.get(character, character)
                    if last.get(pin_id) != character:
                        last[pin_id] = character
                        write(f"{character}{pin_id}\n")

    total = sum(len(cells) for cells in registers.values())
    print(f"registers {total} mapped {len(pins)} unmatched {unmatched}")
    if arguments.still:
        print(f"{arguments.still} takes {len(still_values)} value(s): {' '.join(sorted(still_values))}")
        if len(still_values) != 1:
            return 1
    return 0 if pins else 1


if __name__ == "__main__":
    sys.exit(main())
