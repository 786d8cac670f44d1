#!/usr/bin/env python3
"""Float64 check of the Jacobi rotation convention and its fixed-point constants."""

import math
import pathlib
import re

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]


def inner_rotation(a, d, b):
    e = a - d
    sign = 1.0 if e >= 0.0 else -1.0
    theta = math.atan2(sign * 2.0 * abs(b), abs(e)) / 2.0
    c = math.cos(theta)
    g = math.sin(theta) * np.exp(1j * np.angle(b))
    return theta, c, g


def check_convention(pairs=10000, seed=11):
    rng = np.random.default_rng(seed)
    worst = 0.0
    for n in range(pairs):
        a, d = rng.standard_normal(2)
        if n % 4 == 0:
            d = a
        b = complex(*rng.standard_normal(2))
        theta, c, g = inner_rotation(a, d, b)
        assert abs(theta) <= math.pi / 4 + 1e-15
        u = np.array([[c, -g], [np.conj(g), c]])
        matrix = np.array([[a, b], [np.conj(b), d]])
        rotated = u.conj().T @ matrix @ u
        assert np.allclose(u.conj().T @ u, np.eye(2), atol=1e-14)
        worst = max(worst, abs(rotated[0, 1]) / np.abs(matrix).max())
    assert worst < 1e-12, worst
    return worst


def constants():
    gain18 = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(18))
    gain20 = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(20))
    alpha = [math.floor(math.atan(2.0**-i) * 2**22 + 0.5) for i in range(20)]
    table30 = [math.floor(math.atan(2.0**-i) * 2**30 + 0.5) for i in range(32)]
    assert all((table30[i] + 2**7) >> 8 == alpha[i] for i in range(20))
    return {
        "K18": gain18,
        "K20": gain20,
        "KE": math.floor(gain18 * 2**17 + 0.5),
        "P": math.floor(2**26 / gain20 + 0.5),
        "alpha": alpha,
        "table30": table30,
    }


def check_rtl(values):
    stage = (ROOT / "rtl/common/cm_cordic_stage.sv").read_text()
    table = stage[stage.index("ATAN_TABLE[32]"):stage.index("};")]
    assert [int(v) for v in re.findall(r"32'd(\d+)", table)] == values["table30"]
    diag = (ROOT / "rtl/jacobi/cm_jacobi_diag.sv").read_text()
    assert f"18'd{values['KE']}" in diag and f"TRIG_W'({values['P']})" in diag


if __name__ == "__main__":
    print(f"worst |offdiag| / max |A|: {check_convention():.3g}")
    values = constants()
    for name, value in values.items():
        print(f"{name}: {value}")
    check_rtl(values)
    print("RTL constants match")
