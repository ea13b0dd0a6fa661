#!/usr/bin/env python3
# Three-copy cell check of a netlist

import argparse
import gzip
import json
import re
import sys

COPY_COUNT = 3
SHOWN_FAULTS = 12

# Copy registers as the netlist writer names them (u.x.value_q[3]$_DFF_PN0_), after plain()
REGISTER = re.compile(
    r"^(?P<cell>.+)\.gen_copy\[(?P<copy>\d+)\]\.u_copy\.value_q(?:\[(?P<bit>\d+)\])?(?:\$.*)?$")
COPY_PATH = re.compile(r"^(.+\.gen_copy\[\d+\]\.u_copy)\.")
RTL_REGISTER = re.compile(r"^(?P<cell>.+)\.gen_copy\[\d+\]\.u_copy\.value_q$")

LIBERTY_ITEM = re.compile(
    r'(\w+)\s*\(([^)]*)\)\s*\{|\}|(\w+)\s*:\s*("[^"]*"|[^;\n]*)\s*;')
TOKEN = re.compile(
    r"\s+|//[^\n]*|/\*.*?\*/|\\\S+|\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|[A-Za-z_][\w$]*|\d+"
    r"|[()\[\]{}.,;:=#]", re.S)
STATE_GROUPS = {"ff", "latch", "ff_bank", "latch_bank", "statetable", "memory"}


class Fault(Exception):
    pass


def plain(name):
    # Drop the escapes and take the router's hierarchy separator as the writer's
    if name.startswith("\\"):
        name = name[1:]
    return name.replace("\\", "").replace("/", ".")


def read_liberty(paths):
    cells = {}
    for path in paths:
        # Keep the lines that open or close a group or give a direction or function
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            lines = [line for line in handle
                     if "{" in line or "}" in line or "direction" in line
                     or "function" in line or "next_state" in line]
        text = re.sub(r"/\*.*?\*/", "", "".join(lines), flags=re.S)
        stack = []
        for match in LIBERTY_ITEM.finditer(text):
            group, name, attribute, value = match.groups()
            if group:
                name = name.strip().strip('"')
                stack.append((group, name))
                if group == "cell" and len(stack) == 2:
                    cells[name] = {"pins": {}, "state": False, "data": set()}
                elif len(stack) == 3 and stack[1][0] == "cell":
                    cell = cells[stack[1][1]]
                    if group in ("pin", "bus", "bundle"):
                        cell["pins"][name] = {"direction": None, "function": None}
                    elif group in STATE_GROUPS:
                        cell["state"] = True
            elif match.group(0) == "}":
                if not stack:
                    raise Fault(f"{path}: unbalanced braces")
                stack.pop()
            elif len(stack) >= 3 and stack[1][0] == "cell":
                cell = cells[stack[1][1]]
                value = value.strip().strip('"').strip()
                if len(stack) == 3 and stack[2][0] in ("pin", "bus", "bundle") and \
                        attribute in ("direction", "function"):
                    cell["pins"][stack[2][1]][attribute] = value
                elif stack[2][0] == "ff" and attribute == "next_state":
                    cell["data"].update(re.findall(r"[A-Za-z_]\w*", value))
    # Sort the cells into registers and memories, ties, buffers and inverters, and logic
    for cell in cells.values():
        inputs = [pin for pin, info in cell["pins"].items() if info["direction"] == "input"]
        outputs = [pin for pin, info in cell["pins"].items() if info["direction"] == "output"]
        cell["inputs"], cell["outputs"] = inputs, outputs
        functions = [cell["pins"][pin]["function"] for pin in outputs]
        if cell["state"] or None in functions:
            cell["kind"] = "state"
        elif not inputs:
            cell["kind"] = "tie"
        elif len(inputs) == 1 and len(outputs) == 1 and \
                re.sub(r"[\s()!']", "", functions[0]) == inputs[0]:
            cell["kind"] = "buffer"
        else:
            cell["kind"] = "logic"
    return cells


class Netlist:
    def __init__(self, path, cells):
        with open(path) as handle:
            self.text = handle.read()
        self.cells = cells
        self.vectors = {}
        self.inputs = set()
        self.drivers = {}
        self.instances = {}
        self.errors = []
        self.modules = 0
        self.parse()

    def line(self, offset):
        return self.text.count("\n", 0, offset) + 1

    def parse(self):
        # Take one statement at a time, and refuse any text that no token accounts for
        words, start, covered = [], 0, 0
        for match in TOKEN.finditer(self.text):
            if match.start() != covered:
                break
            covered = match.end()
            word = match.group(0)
            if word[0].isspace() or word[:2] in ("//", "/*"):
                continue
            if not words:
                start = match.start()
            if word == "endmodule" and not words:
                continue
            if word != ";":
                words.append(word)
                continue
            try:
                self.statement(words)
            except (Fault, IndexError, ValueError) as error:
                self.errors.append(f"line {self.line(start)}: {error or 'cannot be parsed'}")
            words = []
        if covered != len(self.text):
            self.errors.append(f"line {self.line(covered)}: cannot be parsed")
        elif words:
            self.errors.append(f"line {self.line(start)}: statement without an end")
        if self.modules != 1:
            self.errors.insert(0, f"{self.modules} modules, where a flat netlist has one")

    def statement(self, words):
        keyword = words[0]
        if keyword == "module":
            self.modules += 1
        elif keyword in ("input", "output", "inout", "wire"):
            rest = words[1:]
            bounds = None
            if rest[0] == "[":
                if rest[2] != ":" or rest[4] != "]":
                    raise Fault("cannot be parsed")
                bounds = (int(rest[1]), int(rest[3]))
                rest = rest[5:]
            for name in rest[0::2]:
                if bounds:
                    self.vectors[name] = bounds
                if keyword == "input":
                    self.inputs.update(self.bits([name]))
            if any(separator != "," for separator in rest[1::2]):
                raise Fault("cannot be parsed")
        elif keyword == "assign":
            split = words.index("=")
            targets, sources = self.bits(words[1:split]), self.bits(words[split + 1:])
            if len(targets) != len(sources):
                raise Fault("assignment of unlike widths")
            for target, source in zip(targets, sources):
                self.drive(target, ("assign", source))
        else:
            self.instance(words)

    def instance(self, words):
        kind, name = words[0], plain(words[1])
        if kind not in self.cells:
            raise Fault(f"cell {kind} is in no Liberty file")
        if words[2] != "(" or words[-1] != ")":
            raise Fault("cannot be parsed")
        cell = self.cells[kind]
        pins = {}
        position = 3
        while words[position] == ".":
            pin = words[position + 1]
            if words[position + 2] != "(" or pin not in cell["pins"]:
                raise Fault(f"pin {pin} of {kind} cannot be parsed")
            depth, end = 1, position + 3
            while depth:
                depth += {"(": 1, ")": -1}.get(words[end], 0)
                end += 1
            pins[pin] = self.bits(words[position + 3:end - 1])
            position = end
            if words[position] == ",":
                position += 1
        if position != len(words) - 1:
            raise Fault("cannot be parsed")
        if name in self.instances:
            raise Fault(f"instance {name} is written twice")
        self.instances[name] = (kind, pins)
        for pin in cell["outputs"]:
            for bit in pins.get(pin, []):
                self.drive(bit, name)

    def drive(self, bit, driver):
        if bit[0] is None:
            raise Fault("a constant is driven")
        if bit in self.drivers or bit in self.inputs:
            raise Fault(f"net {bit[0]} has two drivers")
        self.drivers[bit] = driver

    def bits(self, words):
        # Expand a connection to bits, most significant first: names, selects, constants and
        # concatenations
        bits = []
        position = 0
        while position < len(words):
            word = words[position]
            if word in ("{", "}", ","):
                position += 1
            elif "'" in word:
                size, value = word.split("'")
                bits.extend([(None, value)] * int(size or 32))
                position += 1
            elif re.match(r"[\\A-Za-z_]", word):
                name = word
                if position + 1 < len(words) and words[position + 1] == "[":
                    if words[position + 3] == "]":
                        bits.append((name, int(words[position + 2])))
                        position += 4
                    elif words[position + 3] == ":" and words[position + 5] == "]":
                        high, low = int(words[position + 2]), int(words[position + 4])
                        step = -1 if high >= low else 1
                        bits.extend((name, index) for index in range(high, low + step, step))
                        position += 6
                    else:
                        raise Fault("cannot be parsed")
                elif name in self.vectors:
                    high, low = self.vectors[name]
                    step = -1 if high >= low else 1
                    bits.extend((name, index) for index in range(high, low + step, step))
                    position += 1
                else:
                    bits.append((name, None))
                    position += 1
            else:
                raise Fault(f"unexpected {word}")
        return bits


def expected_bits(path):
    # Stored bits of the elaborated RTL: the register outputs named value_q inside a copy
    with open(path) as handle:
        design = json.load(handle)
    modules = {name: module for name, module in design["modules"].items()
               if "blackbox" not in module.get("attributes", {})}
    tops = list(modules)
    if len(tops) > 1:
        tops = [name for name in tops
                if "1" in str(modules[name].get("attributes", {}).get("top", ""))]
    if len(tops) != 1:
        raise Fault(f"{path}: no single top module")
    module = modules[tops[0]]
    outputs = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"]:
            outputs.update(bit for bit in cell["connections"].get("Q", []) if isinstance(bit, int))
    bits = set()
    for name, net in module["netnames"].items():
        match = RTL_REGISTER.match(plain(name))
        if not match:
            continue
        offset, width = net.get("offset", 0), len(net["bits"])
        for position, bit in enumerate(net["bits"]):
            if bit in outputs:
                index = offset + (width - 1 - position if net.get("upto") else position)
                bits.add((match["cell"], index))
    return bits


def check(netlist, rtl_bits):
    faults = list(netlist.errors)
    cells = netlist.cells

    # Find the copy registers by name
    registers = {}
    for name, (kind, _) in netlist.instances.items():
        if cells[kind]["kind"] != "state":
            continue
        match = REGISTER.match(name)
        if match:
            registers[name] = (match["cell"], int(match["copy"]), int(match["bit"] or 0))
        elif COPY_PATH.match(name):
            faults.append(f"{name}: a register inside a copy that is not value_q")

    # Group the copies by cell and bit
    stored = {}
    for name, (cell, copy, bit) in registers.items():
        stored.setdefault((cell, bit), {})[copy] = name
    for (cell, bit), copies in sorted(stored.items()):
        if sorted(copies) != list(range(COPY_COUNT)):
            faults.append(f"{cell} bit {bit}: copies {sorted(copies)}, not 0 to {COPY_COUNT - 1}")

    # Compare the stored bits with the RTL
    found = set(stored)
    if not found and rtl_bits:
        faults.append(f"no cell registers, where the RTL elaborates {len(rtl_bits)} stored bits")
    for cell, bit in sorted(rtl_bits - found):
        faults.append(f"{cell} bit {bit}: in the RTL, not in the netlist")
    for cell, bit in sorted(found - rtl_bits):
        faults.append(f"{cell} bit {bit}: in the netlist, not in the RTL")

    # Walk back from the data pin of every copy
    voters = 0
    for name, (cell, copy, bit) in sorted(registers.items()):
        own = f"{cell}.gen_copy[{copy}].u_copy"
        kind, pins = netlist.instances[name]
        if not cells[kind]["data"]:
            faults.append(f"{name}: {kind} has no data pin")
            continue
        pending = [(net, True) for pin in cells[kind]["data"] for net in pins.get(pin, [])]
        if not pending:
            faults.append(f"{name}: data pin not connected")
            continue
        # Pass buffers and inverters anywhere, follow logic inside the copy, and stop at
        # registers, ports and logic outside it
        seen, logic, leaves, problems = set(), 0, set(), []
        while pending:
            net, ahead = pending.pop()
            if (net, ahead) in seen or net[0] is None:
                continue
            seen.add((net, ahead))
            driver = netlist.drivers.get(net)
            if driver is None:
                if net not in netlist.inputs:
                    problems.append(f"net {net[0]} has no driver")
                continue
            if driver[0] == "assign":
                pending.append((driver[1], ahead))
                continue
            driver_kind, driver_pins = netlist.instances[driver]
            info = cells[driver_kind]
            if info["kind"] == "state":
                leaves.add(driver)
                continue
            if info["kind"] == "tie":
                continue
            inputs = [(bit_net, ahead) for pin in info["inputs"]
                      for bit_net in driver_pins.get(pin, [])]
            if info["kind"] == "buffer":
                pending.extend(inputs)
                continue
            home = COPY_PATH.match(driver)
            home = home.group(1) if home else None
            if home == own:
                logic += 1
                pending.extend((bit_net, False) for bit_net, _ in inputs)
            elif ahead:
                problems.append(f"loaded by {driver} outside its copy")
            elif home:
                problems.append(f"reads {driver} inside another copy")
        # Require the copy's own logic and a vote over all three copies of the bit
        votes = {registers[leaf][1] for leaf in leaves
                 if leaf in registers and registers[leaf][0] == cell and registers[leaf][2] == bit}
        missing = sorted(set(range(COPY_COUNT)) - votes)
        if not problems and not logic:
            problems.append("no logic cell of its own copy before the data pin")
        elif not problems and missing:
            problems.append(f"its vote reads no copy {missing} of the bit")
        if problems:
            faults.extend(f"{name}: {problem}" for problem in problems)
        else:
            voters += 1

    summary = (f"{len({cell for cell, _ in stored})} cells, {len(stored)} bits "
               f"({len(rtl_bits)} in the RTL), {len(registers)} copies, {voters} voters")
    return summary, faults


def main():
    parser = argparse.ArgumentParser(description="Check that every stored bit of a three-copy "
                                     "cell keeps three copies, each loaded through its own voter.")
    parser.add_argument("netlist", help="flat gate netlist")
    parser.add_argument("--rtl", required=True, help="elaborated RTL in JSON netlist form")
    parser.add_argument("--lib", action="append", required=True, help="Liberty file, once for each")
    args = parser.parse_args()

    try:
        print(f"copies: reading {len(args.lib)} Liberty files", flush=True)
        cells = read_liberty(args.lib)
        rtl_bits = expected_bits(args.rtl)
        print(f"copies: reading {args.netlist}", flush=True)
        netlist = Netlist(args.netlist, cells)
        summary, faults = check(netlist, rtl_bits)
    except (OSError, ValueError, KeyError, Fault) as error:
        print(f"copies: FAILED, cannot run: {error}")
        return 1
    print(f"copies: {summary}")
    if faults:
        print(f"copies: FAILED, {len(faults)} faults")
        for fault in faults[:SHOWN_FAULTS]:
            print(f"copies:   {fault}")
        return 1
    print("copies: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
