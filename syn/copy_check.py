#!/usr/bin/env python3
# Three-copy cell check

import json
import re
import sys

COPIES = {0, 1, 2}
REGISTER = re.compile(r"^(.+)\.gen_copy\[(\d+)\]\.u_copy\.value_q(?:\[(\d+)\])?(?:\$.*)?$")
COPY_PATH = re.compile(r"^.+\.gen_copy\[\d+\]\.u_copy\.")


def plain(name):
    # Drop escapes and read the router's hierarchy separator as a dot
    return name.lstrip("\\").replace("\\", "").replace("/", ".")


def walk(cells, registers, name):
    # Follow logic inside the copy, and stop at registers, ports, constants and other logic
    cell, copy, bit = registers[name]
    own, logic, votes, problems, seen = f"{cell}.gen_copy[{copy}].u_copy", 0, set(), [], set()
    pending = [(driver, True) for driver in cells[name][1]]
    while pending:
        driver, ahead = pending.pop()
        if (driver, ahead) in seen or driver in ("<port>", "<constant>"):
            continue
        seen.add((driver, ahead))
        kind, inputs = cells.get(driver, (None, []))
        if kind is None:
            problems.append(f"an input with no driver ({driver})")
        elif kind == "register" and registers.get(driver, ())[::2] == (cell, bit):
            votes.add(registers[driver][1])
        elif kind == "logic" and driver.startswith(own + "."):
            logic += 1
            pending += [(source, False) for source in inputs]
        elif kind == "logic" and (ahead or COPY_PATH.match(driver)):
            problems.append(f"{'loaded by' if ahead else 'reads'} {driver}, outside its copy")
    if not problems and not logic:
        problems.append("no logic cell of its own copy before the data pin")
    elif not problems and COPIES - votes:
        problems.append(f"its vote reads no copy {sorted(COPIES - votes)} of the bit")
    return problems


def main(drivers, reference):
    # Read the drivers report, a cell a line (name, kind, drivers of its inputs) and the count
    print(f"copies: reading {drivers} and {reference}", flush=True)
    with open(drivers) as handle:
        lines = [line.split("\t") for line in handle.read().splitlines()]
    cells = {plain(row[1]): (row[2], [plain(driver) for driver in row[3:]])
             for row in lines[:-1] if row[0] == "cell" and row[2:3] in (["register"], ["logic"])}
    if len(cells) != len(lines) - 1 or lines[-1:] != [["end", str(len(cells))]]:
        sys.exit(f"copies: FAILED, {drivers} holds a line that cannot be read or is cut short")

    # Take the value_q bits of the copies that a register drives in the reference
    with open(reference) as handle:
        module, = [module for module in json.load(handle)["modules"].values()
                   if "blackbox" not in module.get("attributes", {})]
    outputs = {bit for cell in module["cells"].values() if "dff" in cell["type"]
               for bit in cell["connections"]["Q"]}
    expected = {(match[1], net.get("offset", 0) + index) for name, net in module["netnames"].items()
                if (match := REGISTER.match(plain(name)))
                for index, bit in enumerate(net["bits"]) if bit in outputs}

    # Find the copies of every stored bit by name, and compare the bits with the reference
    registers, stored, faults = {}, {}, []
    for name, (kind, _) in cells.items():
        match = REGISTER.match(name)
        if kind == "register" and match:
            registers[name] = (match[1], int(match[2]), int(match[3] or 0))
            stored.setdefault(registers[name][::2], set()).add(int(match[2]))
        elif kind == "register" and COPY_PATH.match(name):
            faults.append(f"{name}: a register inside a copy that is not value_q")
    faults += [f"{cell} bit {bit}: copies {sorted(copies)}, not 0 to 2"
               for (cell, bit), copies in sorted(stored.items()) if copies != COPIES]
    faults += [f"{cell} bit {bit}: not in the {'netlist' if (cell, bit) in expected else 'RTL'}"
               for cell, bit in sorted(expected ^ stored.keys())]

    # Walk back from the data pin of every copy
    problems = {name: walk(cells, registers, name) for name in sorted(registers)}
    faults += [f"{name}: {problem}" for name, found in problems.items() for problem in found]
    voters = sum(not found for found in problems.values())
    print(f"copies: {len({cell for cell, _ in stored})} cells, {len(stored)} bits "
          f"({len(expected)} in the reference), {len(registers)} copies, {voters} voters")
    print(f"copies: FAILED, {len(faults)} faults" if faults else "copies: passed")
    for fault in faults[:12]:
        print(f"copies:   {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]) if len(sys.argv) == 3 else "usage: copy_check.py DRIVERS REF_JSON")
