"""Register header against the reference model's register map."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

from model import regs

ROOT = Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "bw_regs.h"
DEFINE = re.compile(r"^#define\s+(BW_[A-Z0-9_]+)(\([a-z]+\))?\s+(.+?)\s*(/\*.*)?$")


def header_macros():
    """Names of the header's object-like and one-argument macros."""
    plain, function = [], []
    for line in HEADER.read_text().splitlines():
        match = DEFINE.match(line)
        if not match or match.group(1) == "BW_REGS_H":
            continue
        (function if match.group(2) else plain).append(match.group(1))
    return plain, function


def evaluate(names, calls, tmp_path):
    """Compile the header with a C compiler and print every value, so the header is read as C."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        pytest.fail("no C compiler to read sw/bw_regs.h")
    lines = ['#include <stdio.h>', '#include "bw_regs.h"', "int main(void) {"]
    for name in names:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for name, argument in calls:
        lines.append(f'  printf("{name}({argument}) %llu\\n", (unsigned long long)({name}({argument})));')
    lines += ["  return 0;", "}"]
    source = tmp_path / "values.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "values"
    subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", "-I", str(HEADER.parent),
                    "-o", str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return dict(line.rsplit(" ", 1) for line in output.splitlines())


def model_name(macro):
    """The reference model's name for a header macro, or None."""
    name = macro[len("BW_"):]
    for prefix in ("REG_", "CREG_", ""):
        if name.startswith(prefix) and isinstance(getattr(regs, name[len(prefix):], None), int):
            return name[len(prefix):]
    return None


def test_header_matches_model(tmp_path):
    plain, function = header_macros()
    assert plain, "no macros read from sw/bw_regs.h"
    calls = [(name, w) for name in function if name.startswith("BW_CREG_WIN_") for w in range(4)]
    values = {key: int(value) for key, value in evaluate(plain, calls, tmp_path).items()}

    compared = 0
    for macro in plain:
        name = model_name(macro)
        if name is None:
            continue
        assert values[macro] == getattr(regs, name) & 0xFFFFFFFFFFFFFFFF, \
            f"{macro} is {values[macro]:#x}, the model's {name} is {getattr(regs, name):#x}"
        compared += 1
    for macro, w in calls:
        field = macro[len("BW_CREG_"):]
        expected = getattr(regs, field) + regs.WIN_STRIDE * w
        assert values[f"{macro}({w})"] == expected, f"{macro}({w})"
        compared += 1
    print(f"compared {compared} header values with the model")
    assert compared >= 40, f"only {compared} header macros matched a model name"


def test_model_registers_in_header(tmp_path):
    """Every register offset the model knows has a macro of the same value."""
    plain, function = header_macros()
    calls = [(name, w) for name in function if name.startswith("BW_CREG_WIN_") for w in range(4)]
    values = {key: int(value) for key, value in evaluate(plain, calls, tmp_path).items()}
    for macro_prefix, group in (("BW_REG_", regs.GLOBAL_REGS), ("BW_CREG_", regs.CONTEXT_REGS)):
        for offset in group:
            matches = [m for m in values if m.startswith(macro_prefix) and values[m] == offset]
            assert matches, f"register at {offset:#x} has no {macro_prefix} macro"
