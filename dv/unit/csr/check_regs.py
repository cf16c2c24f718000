#!/usr/bin/env python3
# Register header and the tests' register map against the specification

import os
import re
import shutil
import subprocess
import sys

# Header macros that stand for several registers of one reset value
RESET_GROUPS = {
    "FLUSH_RANGE": ["FLUSH_BASE_LO", "FLUSH_BASE_HI", "FLUSH_LIMIT_LO", "FLUSH_LIMIT_HI"],
    "OCC": ["OCC_TRK", "OCC_SF", "OCC_POOL"],
}

problems = []


def problem(text):
    problems.append(text)
    print(f"regs: ERROR {text}")


def number(text):
    return int(text.replace("_", ""), 0)


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# Read one list-table as rows of cells, each cell one line of text
def list_table(lines, title):
    start = next((i for i, line in enumerate(lines) if line.startswith(".. list-table::")
                  and line.split("::", 1)[1].strip() == title), None)
    if start is None:
        problem(f"no table '{title}' in the specification")
        return []
    rows = []
    for line in lines[start + 1:]:
        if line.strip() and not line.startswith(" "):
            break
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    return rows[1:] if rows else rows


# Read the register map, the STATUS fields and the interrupt bits
def read_spec(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    registers = []
    ranges = {}
    for cells in list_table(lines, "Register map"):
        if len(cells) != 5:
            problem(f"register map row without five cells: {cells}")
            continue
        offset, name, access, reset, contents = cells
        offset_match = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?: \+ (\d+) \*(\w)\*)?", offset)
        name_match = re.fullmatch(r"``(\w+)``(?:\\ \*(\w)\*(?: \(\*\w\* = (\d+) to (\d+)\))?)?", name)
        if not offset_match or not name_match:
            problem(f"register map row not understood: {offset} {name}")
            continue
        variable = offset_match.group(3)
        if variable != name_match.group(2):
            problem(f"{name}: index in the offset and the name differ")
            continue
        if name_match.group(3):
            ranges[variable] = range(int(name_match.group(3)), int(name_match.group(4)) + 1)
        fields = [(f, int(h), int(l if l else h)) for f, h, l in
                  re.findall(r"``(\w+)`` \[(\d+)(?::(\d+))?\]", contents)]
        registers.append({
            "name": name_match.group(1), "base": number(offset_match.group(1)),
            "stride": int(offset_match.group(2) or 0), "variable": variable,
            "access": access, "reset": None if reset == "none" else number(reset),
            "contents": contents, "fields": fields})
    for register in registers:
        if register["variable"] and register["variable"] not in ranges:
            problem(f"{register['name']}: no range for *{register['variable']}*")
    status = [(c[0].strip("`"), c[1], c[2]) for c in list_table(lines, "``STATUS`` fields")]
    irq = [(c[0].strip("`"), c[1], c[2]) for c in list_table(lines, "``IRQ_STATUS`` and ``IRQ_ENABLE`` bits")]
    numbers = {
        "ERR_SRC": {int(c[0]) for c in list_table(lines, "Error sources")},
        "ERR_COUNT": {int(c[0]) for c in list_table(lines, "Error count classes")},
        "ERR": {int(c[2]) for c in list_table(lines, "Error events")},
    }
    return registers, ranges, status, irq, numbers


# Read the macro names and the offset block of the header
def read_header(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    names = set(re.findall(r"^#define\s+(\w+)", text, re.M))
    block = re.search(r"/\* Register offsets \*/\n(.*?)\n\s*\n", text, re.S)
    offsets = re.findall(r"^#define\s+SHN_(\w+)", block.group(1), re.M) if block else []
    if not block:
        problem("no 'Register offsets' block in the header")
    return names, offsets


def bits(text):
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    if not match:
        problem(f"bit range not understood: {text}")
        return 0, 0
    return int(match.group(1)), int(match.group(2) or match.group(1))


def main():
    spec_path, header_path, build = sys.argv[1:4]
    sources = sys.argv[4:]
    print(f"regs: comparing {header_path} with the register map of {spec_path}")
    registers, ranges, status, irq, numbers = read_spec(spec_path)
    names, offsets = read_header(header_path)
    checks = []
    for what, rows in (("register map", registers), ("STATUS field", status), ("interrupt bit", irq)):
        if not rows:
            problem(f"no {what} rows read from the specification")

    # Pick the first macro that the header defines
    def first_macro(candidates):
        return next((c for c in candidates if c in names), None)

    def expect(what, expression, value):
        checks.append((what, expression, value))

    by_name = {r["name"]: r for r in registers}
    for register in registers:
        name = register["name"]
        macro = f"SHN_{name}"
        if macro not in names:
            problem(f"{name}: no offset macro {macro}")
            continue

        # Offsets of every index
        if register["variable"]:
            for index in ranges.get(register["variable"], []):
                expect(f"{name}{index} offset", f"{macro}({index})",
                       register["base"] + register["stride"] * index)
        else:
            expect(f"{name} offset", macro, register["base"])

        # Reset value under the register's own name or its group's
        if register["reset"] is not None:
            groups = [g for g, members in RESET_GROUPS.items() if name in members]
            reset = first_macro([f"SHN_{name}_RESET"] + [f"SHN_{g}_RESET" for g in groups])
            if reset is None:
                problem(f"{name}: no reset macro SHN_{name}_RESET")
            else:
                expect(f"{name} reset", reset, register["reset"])

        # Fields, under the register's name or a shorter prefix of it
        words = name.split("_")
        for field, high, low in register["fields"]:
            candidates = []
            for length in range(len(words), 0, -1):
                prefix = "_".join(words[:length])
                candidates.append(f"SHN_{prefix}_{field}_MASK")
                if high == low:
                    candidates.append(f"SHN_{prefix}_{field}")
            if len(register["fields"]) == 1:
                candidates.append(f"SHN_{name}_MASK")
            field_macro = first_macro(c for c in candidates if c[4:] not in by_name)
            if field_macro is None:
                problem(f"{name}.{field}: no field macro (tried {', '.join(candidates)})")
                continue
            expect(f"{name}.{field} mask", field_macro, mask_of(high, low))
            shift = field_macro[:-5] + "_SHIFT" if field_macro.endswith("_MASK") else None
            if shift in names:
                expect(f"{name}.{field} shift", shift, low)

    # Every offset macro of the header names a register of the map
    for offset in offsets:
        if offset not in by_name:
            problem(f"header offset SHN_{offset} is not in the register map")

    # Every reset macro names a register or a group
    for macro in sorted(n for n in names if n.startswith("SHN_") and n.endswith("_RESET")):
        stem = macro[4:-6]
        if stem not in by_name and stem not in RESET_GROUPS:
            problem(f"header reset macro {macro} names no register of the map")

    # Sizes from the index ranges and the minimum sum
    if "p" in ranges:
        expect("partitions", "SHN_NUM_PARTS", len(ranges["p"]))
    if "n" in ranges:
        expect("error counts", "SHN_NUM_ERR_COUNTS", len(ranges["n"]))
    trk_min = by_name.get("TRK_MIN")
    limit = re.search(r"more than (\d+)", trk_min["contents"]) if trk_min else None
    if limit:
        expect("tracker minimum sum", "SHN_TRK_MIN_SUM_MAX", int(limit.group(1)))
    else:
        problem("no minimum sum in the TRK_MIN row")

    # Partition map fields
    agents = 0
    for name in ("PART_MAP0", "PART_MAP1"):
        register = by_name.get(name)
        match = register and re.search(r"agent (?:(\d+) \+ )?\*a\* \((?:\*a\* = )?(\d+) to (\d+)\) in bits "
                                       r"\[2\\ \*a\*\\ \+1 : 2\\ \*a\*\]", register["contents"])
        if not match:
            problem(f"{name}: agent field rule not understood")
            continue
        first = int(match.group(1) or 0)
        for a in range(int(match.group(2)), int(match.group(3)) + 1):
            expect(f"agent {first + a} register", f"SHN_PART_MAP_REG({first + a})", register["base"])
            expect(f"agent {first + a} shift", f"SHN_PART_MAP_SHIFT({first + a})", 2 * a)
            agents += 1
    expect("partition field mask", "SHN_PART_MAP_FIELD_MASK", 3)
    expect("partition field width", "SHN_PART_MAP_WIDTH", 2)
    expect("agents", "SHN_NUM_AGENTS", agents)

    # STATUS fields, and their resets against the register's
    status_reset = 0
    for field, field_bits, reset in status:
        high, low = bits(field_bits)
        expect(f"STATUS.{field} mask", f"SHN_STATUS_{field}_MASK", mask_of(high, low))
        expect(f"STATUS.{field} shift", f"SHN_STATUS_{field}_SHIFT", low)
        status_reset |= number(reset) << low
    if "STATUS" in by_name and by_name["STATUS"]["reset"] != status_reset:
        problem(f"the specification gives STATUS a reset of {by_name['STATUS']['reset']:#010x}, "
                f"but its fields reset to {status_reset:#010x}")

    # Interrupt bits, and their enables against IRQ_ENABLE's reset
    enable_reset = 0
    for field, position, enable in irq:
        high, low = bits(position)
        expect(f"IRQ bit {field}", f"SHN_IRQ_{field}", mask_of(high, low))
        enable_reset |= number(enable) << low
    if "IRQ_ENABLE" in by_name and by_name["IRQ_ENABLE"]["reset"] != enable_reset:
        problem(f"the specification gives IRQ_ENABLE a reset of {by_name['IRQ_ENABLE']['reset']:#010x}, "
                f"but its bits enable {enable_reset:#010x}")

    # Error codes, sources and count classes, compared as sets of values
    listed = {}
    for macro in sorted(names):
        match = re.fullmatch(r"SHN_(ERR_SRC|ERR_COUNT|ERR)_\w+", macro)
        if match and not re.match(r"SHN_ERR_(CTRL|LOG|COUNT$|COUNT_RESET)", macro):
            listed.setdefault(match.group(1), []).append(macro)
            expect(f"{match.group(1)} value", macro, None)

    # Compile the expressions against the header and print their values
    missing = sorted({m for _, e, _ in checks for m in re.findall(r"SHN_\w+", e) if m not in names})
    for macro in missing:
        problem(f"no macro {macro} in the header")
    checks = [c for c in checks if not set(re.findall(r"SHN_\w+", c[1])) & set(missing)]
    os.makedirs(build, exist_ok=True)
    source = os.path.join(build, "check_regs.c")
    program = os.path.join(build, "check_regs")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write(f'#include <stdio.h>\n#include "{os.path.abspath(header_path)}"\nint main(void) {{\n')
        for _, expression, _ in checks:
            handle.write(f'  printf("%lu\\n", (unsigned long)({expression}));\n')
        handle.write("  return 0;\n}\n")
    if not shutil.which("gcc"):
        problem("gcc not found")
        print("regs: FAIL")
        return 1
    compiled = subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-o", program, source],
                              capture_output=True, text=True)
    if compiled.returncode != 0:
        problem(f"the header does not compile: {compiled.stderr.strip()}")
        values = []
    else:
        values = subprocess.run([program], capture_output=True, text=True, check=True).stdout.split()
        if len(values) != len(checks):
            problem(f"{len(values)} values printed for {len(checks)} checks")
    found = {group: set() for group in numbers}
    for (what, expression, value), seen in zip(checks, values):
        if value is None:
            found[what.split()[0]].add(int(seen))
        elif int(seen) != value:
            problem(f"{what}: {expression} is {int(seen):#x}, the specification gives {value:#x}")

    for group, expected in numbers.items():
        if found[group] != expected:
            problem(f"SHN_{group}_ values {sorted(found[group])}, the specification lists {sorted(expected)}")

    # Register offsets and reset values that the testbenches type in
    offsets_seen = 0
    resets_seen = 0
    map_rows = 0
    mapped = set()
    for path in sources:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        for name, value in re.findall(r"localparam logic \[[^]]+\] (?:REG_)?(\w+) = 12'h([0-9A-Fa-f]+);", text):
            index = None
            register = by_name.get(name)
            if register is None and name[-1].isdigit() and name[:-1] in by_name:
                register, index = by_name[name[:-1]], int(name[-1])
            if register is None or bool(register["variable"]) != (index is not None):
                continue
            offsets_seen += 1
            offset = register["base"] + register["stride"] * (index or 0)
            if int(value, 16) != offset:
                problem(f"{os.path.basename(path)}: {name} is 0x{value}, the specification gives {offset:#05x}")
        for name, value in re.findall(r"localparam logic \[[^]]+\] (\w+)_RESET(?:_VALUE)? = 32'h([0-9A-Fa-f_]+);", text):
            register = by_name.get(name)
            if register is None or register["reset"] is None:
                continue
            resets_seen += 1
            if number("0x" + value) != register["reset"]:
                problem(f"{os.path.basename(path)}: {name} reset is 0x{value}, "
                        f"the specification gives {register['reset']:#010x}")

        # Rows of the top-level test's own register map
        constants = dict(re.findall(r"localparam logic \[[^]]+\] (\w+) = (32'h[0-9A-Fa-f_]+);", text))
        for offset, stride, name, indexed, access, reset in re.findall(
                r"map_add\(12'h([0-9A-Fa-f]+)(?: \+ 12'\((\d+) \* \w+\))?, "
                r"(?:\"(\w+)\"|\$sformatf\(\"(\w+?)%0d\", \w+\)), ACCESS_(\w+), ([^,]+),", text):
            register = by_name.get(name or indexed)
            map_rows += 1
            mapped.add(name or indexed)
            if register is None:
                problem(f"{os.path.basename(path)}: map row {name or indexed} is not in the register map")
                continue
            if (int(offset, 16), int(stride or 0)) != (register["base"], register["stride"]):
                problem(f"{os.path.basename(path)}: map row {register['name']} at 0x{offset} stride "
                        f"{stride or 0}, the specification gives {register['base']:#05x} stride {register['stride']}")
            if access != register["access"]:
                problem(f"{os.path.basename(path)}: map row {register['name']} is {access}, "
                        f"the specification gives {register['access']}")
            reset = constants.get(reset.strip(), reset.strip())
            expected = register["reset"] or 0
            if not reset.startswith("32'h") or number("0x" + reset[4:]) != expected:
                problem(f"{os.path.basename(path)}: map row {register['name']} resets to {reset}, "
                        f"the specification gives {expected:#010x}")
    if map_rows and set(by_name) - mapped:
        problem(f"the tests' register map leaves out {' '.join(sorted(set(by_name) - mapped))}")
    if sources:
        print(f"regs: {offsets_seen} register offsets, {resets_seen} reset values and {map_rows} register "
              f"map rows compared in {len(sources)} testbench files")

    # Name the header values that no check covers
    used = {m for _, e, _ in checks for m in re.findall(r"SHN_\w+", e)}
    unused = sorted(n for n in names if n.startswith("SHN_") and n not in used and n != "SHN_REGS_H")
    print(f"regs: {len(unused)} header macros not compared: {' '.join(unused)}")
    print(f"regs: {len(registers)} registers, {len(checks)} header values compared, "
          f"{len(problems)} differences")
    print("regs: PASS" if not problems else "regs: FAIL")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
