#!/usr/bin/env python3
"""Compares the software register header with the RTL register map."""
import os
import re
import subprocess
import sys
import tempfile

# register map, header, C prefix and RTL names whose C form is not the plain one
BLOCKS = [
    ("rtl/include/mpc_regmap.vh", "sw/mpc_regs.h", "MPC_", {
        "ADDR_THERM_LIMIT0": "MPC_THERM_LIMIT(0)",
        "ADDR_LOG_DATA0": "MPC_LOG_DATA(0)",
        "ADDR_COEF_BASE": "MPC_COEF(0, 0)",
        "ADDR_STAGE_BASE": "MPC_STAGE(0)",
        "ADDR_STAGE_STRIDE": "(MPC_STAGE(1) - MPC_STAGE(0))",
        "ID_VALUE": "MPC_ID_VALUE",
        "VERSION_VALUE": "MPC_VERSION_VALUE",
    }),
    ("rtl/fbs/include/mpc_fbs_regmap.vh", "sw/mpc_fbs_regs.h", "MPC_FBS_", {
        "ADDR_MASK_BASE": "MPC_FBS_MASK_LO(0)",
        "ADDR_PATTERN_BASE": "MPC_FBS_PATTERN_LO(0)",
        "ADDR_CAL_BASE": "MPC_FBS_CAL_WEIGHT(0)",
        "ADDR_ARRAY_STRIDE": "(MPC_FBS_MASK_LO(1) - MPC_FBS_MASK_LO(0))",
        "ID_VALUE": "MPC_FBS_ID_VALUE",
        "VERSION_VALUE": "MPC_FBS_VERSION_VALUE",
        "STATUS_PENDING_LSB": "__builtin_ctz(MPC_FBS_STATUS_PENDING(0xFFFFFFFFu) << 8)",
        "IRQ_W": None,
    }),
]
FIELD_PREFIXES = ("CTRL_", "CAP_", "STATUS_", "IRQ_", "TRIP_CTRL_")


def rtl_constants(vh):
    values = {}
    for line in open(vh):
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


def c_expression(name, prefix, special):
    if name in special:
        return special[name]
    if name.startswith("ADDR_"):
        return prefix + name[len("ADDR_"):]
    if name.startswith("OFS_"):
        return prefix + name
    if name.startswith(FIELD_PREFIXES) and name not in ("IRQ_NUM", "NUM_IRQ"):
        return f"__builtin_ctz({prefix}{name[:-len('_BIT')] if name.endswith('_BIT') else name})"
    return None


def check(vh, header_file, prefix, special):
    pairs = [(name, value, c_expression(name, prefix, special)) for name, value in rtl_constants(vh).items()]
    pairs = [pair for pair in pairs if pair[2]]
    checks = "\n".join(f'  printf("%s %u\\n", "{name}", (unsigned)({expr}));' for name, _, expr in pairs)
    source = f'#include <stdio.h>\n#include "{os.path.abspath(header_file)}"\nint main(void) {{\n{checks}\n  return 0;\n}}\n'
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "check.c")
        open(path, "w").write(source)
        build = subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o", os.path.join(folder, "check"), path],
                               capture_output=True, text=True)
        if build.returncode:
            print(build.stderr)
            return 0, 1
        output = subprocess.run([os.path.join(folder, "check")], capture_output=True, text=True, check=True).stdout
    header = dict(line.split() for line in output.splitlines())
    failed = 0
    for name, value, _ in pairs:
        if int(header[name]) != value:
            print(f"MISMATCH {name}: map {value:#x}, header {int(header[name]):#x}")
            failed += 1
    return len(pairs) - failed, failed


def main():
    passed = failed = 0
    for block in BLOCKS:
        block_passed, block_failed = check(*block)
        passed += block_passed
        failed += block_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
