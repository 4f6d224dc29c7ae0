#!/usr/bin/env python3
"""Compares the software register header with the RTL register map."""
import os
import re
import subprocess
import sys
import tempfile

VH = "rtl/include/mpc_regmap.vh"
HEADER = "sw/mpc_regs.h"

# RTL name -> C expression
SPECIAL = {
    "ADDR_THERM_LIMIT0": "MPC_THERM_LIMIT(0)",
    "ADDR_LOG_DATA0": "MPC_LOG_DATA(0)",
    "ADDR_COEF_BASE": "MPC_COEF(0, 0)",
    "ADDR_STAGE_BASE": "MPC_STAGE(0)",
    "ADDR_STAGE_STRIDE": "(MPC_STAGE(1) - MPC_STAGE(0))",
    "ID_VALUE": "MPC_ID_VALUE",
    "VERSION_VALUE": "MPC_VERSION_VALUE",
}
FIELD_PREFIXES = ("CTRL_", "CAP_", "STATUS_", "IRQ_", "TRIP_CTRL_")


def rtl_constants():
    values = {}
    for line in open(VH):
        match = re.match(r"\s*localparam\s*(\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        name, text = match.group(2), match.group(3).strip()
        number = re.fullmatch(r"(\d+)'h([0-9A-Fa-f_]+)", text)
        if number:
            values[name] = int(number.group(2).replace("_", ""), 16)
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)
    return values


def c_expression(name):
    if name in SPECIAL:
        return SPECIAL[name]
    if name.startswith("ADDR_"):
        return "MPC_" + name[len("ADDR_"):]
    if name.startswith("OFS_"):
        return "MPC_" + name
    if name.startswith(FIELD_PREFIXES) and name not in ("IRQ_NUM", "NUM_IRQ"):
        return f"__builtin_ctz(MPC_{name})"
    return None


def main():
    pairs = [(name, value, c_expression(name)) for name, value in rtl_constants().items()]
    pairs = [pair for pair in pairs if pair[2]]
    checks = "\n".join(f'  printf("%s %u\\n", "{name}", (unsigned)({expr}));' for name, _, expr in pairs)
    source = f'#include <stdio.h>\n#include "{os.path.abspath(HEADER)}"\nint main(void) {{\n{checks}\n  return 0;\n}}\n'
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "check.c")
        open(path, "w").write(source)
        build = subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o", os.path.join(folder, "check"), path],
                               capture_output=True, text=True)
        if build.returncode:
            print(build.stderr)
            print("0 passed, 1 failed")
            return 1
        output = subprocess.run([os.path.join(folder, "check")], capture_output=True, text=True, check=True).stdout
    header = dict(line.split() for line in output.splitlines())
    failed = 0
    for name, value, _ in pairs:
        if int(header[name]) != value:
            print(f"MISMATCH {name}: map {value:#x}, header {int(header[name]):#x}")
            failed += 1
    print(f"{len(pairs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
