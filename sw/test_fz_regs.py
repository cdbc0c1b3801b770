"""Checks that the register header matches the RTL it is generated from."""

import pathlib
import re
import subprocess
import sys

import pytest

SW = pathlib.Path(__file__).resolve().parent
ROOT = SW.parent


def header_defines():
    defines = {}
    for line in (SW / "fz_regs.h").read_text().splitlines():
        match = re.match(r"#define (FZ_\w+)\s+(0x[0-9a-f]+|\d+)u$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


def test_header_is_current():
    result = subprocess.run([sys.executable, str(SW / "gen_fz_regs.py"), "--check"],
                            capture_output=True, text=True, check=False)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr


def test_every_package_address_is_in_header():
    package = (ROOT / "rtl" / "fz_pkg.sv").read_text()
    found = re.findall(r"localparam logic \[APB_ADDR_W-1:0\] (REG_\w+) = 16'h([0-9a-fA-F]{4});",
                       package)
    assert found, "no REG_ localparams in the package"
    defines = header_defines()
    for name, value in found:
        assert defines.get("FZ_" + name) == int(value, 16), name


def test_header_compiles():
    cc = "gcc"
    source = '#include "fz_regs.h"\nint main(void) { return (int)FZ_STREAM_REG(63, 15); }\n'
    try:
        result = subprocess.run([cc, "-fsyntax-only", "-Wall", "-Werror", "-I", str(SW), "-x", "c",
                                 "-"], input=source, capture_output=True, text=True, check=False)
    except FileNotFoundError:
        pytest.fail("no C compiler to check the header with")
    assert result.returncode == 0, result.stderr
