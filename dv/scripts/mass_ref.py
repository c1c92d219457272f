#!/usr/bin/env python3
# =============================================================================
# mass_ref.py : bit-exact mass-squared code, the reference implementation
# =============================================================================
"""Pairwise delta-eta, delta-phi and mass-squared code of two objects.

Written from the interface specification, sections 7.1 and 7.6, on its own
tables and arithmetic. Used by the pairwise unit test and the accuracy check.
"""

import math


def _rnd(x):
    return math.floor(x + 0.5)


def _binade(y):
    return math.floor(math.log2(y * (1.0 + 2.0 ** -24)))


def _tables(func, segments):
    seg = [(0, 0, 0, 0)]
    for i in range(1, segments):
        v0, vh, v1 = func(32 * i), func(32 * i + 16), func(32 * i + 32)
        e = _binade(v0)
        seg.append((_rnd(v0 * 2.0 ** (15 - e)),
                    _rnd((4 * vh - 3 * v0 - v1) / 32 * 2.0 ** (23 - e)),
                    _rnd((v0 - 2 * vh + v1) / 512 * 2.0 ** (23 - e)),
                    e + 32))
    direct = [(0, 0, 0, 0)]
    for f in range(1, 32):
        e = _binade(func(f))
        direct.append((_rnd(func(f) * 2.0 ** (15 - e)), 0, 0, e + 32))
    return seg, direct


_SINH = _tables(lambda d: math.sinh(d / 512.0) ** 2, 128)
_SIN = _tables(lambda t: math.sin(math.pi * t / 4096.0) ** 2, 65)


def _term(tables, arg):
    seg, direct = tables
    i, f = arg >> 5, arg & 31
    if i == 0:
        base, _, _, exp = direct[f]
        return base, exp
    base, slope, curve, exp = seg[i]
    total = base * 256 + f * slope + f * f * curve
    assert total >= 0
    return total >> 8, exp


def deta(eta_a, eta_b):
    """|eta_a - eta_b| in LSB, from two's complement 12-bit fields."""
    def signed(v):
        return v - 4096 if v & 0x800 else v
    return abs(signed(eta_a) - signed(eta_b))


def dphi(phi_a, phi_b):
    """Wrapped |phi_a - phi_b| in LSB, 0 to 2048."""
    d = (phi_a - phi_b) % 4096
    return 4096 - d if d > 2048 else d


def mass_code(pt_a, pt_b, d, t):
    """The 16-bit mass-squared code of pT values pt_a, pt_b, deta d and dphi t."""
    m_s, k_s = _term(_SINH, d)
    m_c, k_c = _term(_SIN, t)
    if k_s >= k_c:
        m_base, k_base, m_other, k_other = m_s, k_s, m_c, k_c
    else:
        m_base, k_base, m_other, k_other = m_c, k_c, m_s, k_s
    total = m_base + (m_other >> (k_base - k_other))
    product = pt_a * pt_b
    if total == 0 or product == 0:
        return 0
    n = total.bit_length() - 16
    total_n = total >> n
    p = product.bit_length() - 1
    product_n = product >> (p - 15) if p >= 15 else product << (15 - p)
    x_full = total_n * product_n
    x = x_full.bit_length() - 1
    rounded = (x_full >> (x - 9)) + ((x_full >> (x - 10)) & 1)
    if rounded == 1024:
        rounded = 512
        x += 1
    exponent = x + p + n + k_base + 4
    assert 1 <= exponent < 128
    return exponent * 512 + rounded - 512


def code_value(code):
    """The value of a mass-squared code."""
    exponent, mant = code >> 9, code & 511
    if exponent == 0:
        return 0.0
    return (512 + mant) / 512.0 * 2.0 ** (exponent - 64)


def pair_entries(obj_a, obj_b):
    """(valid, deta key, dphi key, mass key) of a pair of (valid, pt, eta, phi)."""
    if not (obj_a[0] and obj_b[0]):
        return 0, 0, 0, 0
    d = deta(obj_a[2], obj_b[2])
    t = dphi(obj_a[3], obj_b[3])
    return 1, d, t, mass_code(obj_a[1], obj_b[1], d, t)
