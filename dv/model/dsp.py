"""Signal processing part of the transaction model."""

import math

import numpy as np
from scipy.signal import windows

PHASE_BITS = 32
PHASE_MODULUS = 1 << PHASE_BITS
NCO_AMPLITUDE = 32767
NCO_TOLERANCE = 2
PLAYER_TOLERANCE = 5
SHIFT_MAX = 24
DISC_IN_BITS = 24

# Kaiser window of the SFDR measurement
SFDR_BETA = 20.0
SFDR_HALF_LOBE = 8


def _scalar_or_array(value):
    return value[()] if value.ndim == 0 else value


def nco_phase(n, freq, phase):
    """Phase words (freq*n + phase) mod 2^32 as uint32.

    n holds sample numbers (int or uint64), freq signed 32-bit frequency
    words and phase phase offsets. Each may be a scalar or an array, and the
    arrays broadcast.
    """
    samples = np.asarray(n).astype(np.uint64)
    step = (np.asarray(freq, dtype=np.int64) & 0xFFFFFFFF).astype(np.uint64)
    offset = (np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF).astype(np.uint64)
    # Products wrap modulo 2^64, which keeps every bit below 2^32 exact
    with np.errstate(over="ignore"):
        words = (samples * step + offset) & np.uint64(0xFFFFFFFF)
    return _scalar_or_array(np.asarray(words.astype(np.uint32)))


def nco_ideal(phase):
    """Ideal oscillator outputs 32767*cos and 32767*sin of phase words."""
    angle = 2.0 * np.pi * np.asarray(phase, dtype=np.float64) / PHASE_MODULUS
    return NCO_AMPLITUDE * np.cos(angle), NCO_AMPLITUDE * np.sin(angle)


def integrate_ideal(x, c, s):
    """Float sums of x*c and -x*s over a window."""
    samples = np.asarray(x, dtype=np.float64)
    i_sum = math.fsum(samples * np.asarray(c, dtype=np.float64))
    q_sum = -math.fsum(samples * np.asarray(s, dtype=np.float64))
    return i_sum, q_sum


def integral_tolerance(length):
    """Largest allowed integral error of a window of length samples."""
    return length * (1 << 16)


def sat(value, bits):
    """Saturate a Python int to a signed range of bits."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return max(low, min(high, value))


def to_signed(value, bits):
    """Read the low bits of an int as two's complement."""
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def discriminate(i, q, shift, coef_a, coef_b, thr0, thr1):
    """State and leakage flags of one result, as Python bools.

    All arguments are signed Python ints. The shift field is five bits wide
    and values above 24 act as 24.
    """
    if not 0 <= shift < 32:
        raise ValueError(f"shift {shift} outside the 5-bit field")
    amount = min(int(shift), SHIFT_MAX)
    i24 = sat(int(i) >> amount, DISC_IN_BITS)
    q24 = sat(int(q) >> amount, DISC_IN_BITS)
    projection = int(coef_a) * i24 + int(coef_b) * q24
    return projection > int(thr0), projection > int(thr1)


def player_ideal(ei, eq, c, s):
    """Ideal player output (ei*c - eq*s)/2^15 as float."""
    return (np.asarray(ei, dtype=np.float64) * c - np.asarray(eq, dtype=np.float64) * s) / (1 << 15)


def _lobe_energy(power, half):
    """Sum of power over every run of 2*half+1 bins, circularly."""
    width = 2 * half + 1
    padded = np.concatenate([power[-half:], power, power[:half]])
    cumulative = np.concatenate([[0.0], np.cumsum(padded)])
    return cumulative[width:] - cumulative[:-width]


def sfdr_dbc(samples):
    """Spurious-free dynamic range in dBc of a real or complex tone.

    The samples are weighted by a Kaiser window (beta 20, side lobes below
    -190 dB, main lobe within 7 bins of its centre) and transformed by one
    FFT over their full length, taken circularly over all bins. Each lobe's
    power is the sum of the bin powers within 8 bins of its centre, so the
    figure does not depend on where the tone falls between bins. The carrier
    is the strongest lobe. For real samples its mirror at the negative
    frequency is the carrier too. Every bin whose 17-bin sum overlaps a
    carrier lobe is left out, and the largest remaining 17-bin sum is the
    worst spur. DC counts as a spur unless the carrier sits there.
    """
    data = np.asarray(samples)
    is_real = not np.iscomplexobj(data)
    data = data.astype(np.complex128)
    count = data.size
    if count < 8 * SFDR_HALF_LOBE:
        raise ValueError("too few samples for an SFDR figure")
    weighted = data * windows.kaiser(count, SFDR_BETA, sym=False)
    power = np.abs(np.fft.fft(weighted)) ** 2
    energy = _lobe_energy(power, SFDR_HALF_LOBE)
    carrier_bin = int(np.argmax(energy))
    carrier = energy[carrier_bin]
    if carrier <= 0.0:
        raise ValueError("no carrier in the samples")

    # Mask every bin whose lobe sum reaches into a carrier lobe
    keep = np.ones(count, dtype=bool)
    centres = [carrier_bin]
    if is_real:
        centres.append((count - carrier_bin) % count)
    for centre in centres:
        for step in range(-2 * SFDR_HALF_LOBE, 2 * SFDR_HALF_LOBE + 1):
            keep[(centre + step) % count] = False
    if not keep.any():
        raise ValueError("carrier lobes cover the whole spectrum")
    spur = float(np.max(energy[keep]))
    floor = carrier * 1e-30
    return 10.0 * math.log10(carrier / max(spur, floor))


def _self_test():
    print("dsp: phase law")
    assert nco_phase(3, -1, 5) == 2
    assert nco_phase(1 << 40, 1, 7) == 7
    words = nco_phase(np.arange(4), 0x80000000, 0)
    assert list(words) == [0, 0x80000000, 0, 0x80000000]
    assert nco_phase(np.uint64(2**64 - 1), 1, 0) == 0xFFFFFFFF
    per_sample = nco_phase(np.arange(3), np.array([1, -1, 0x7FFFFFFF]), np.array([0, 0, 1]))
    assert list(per_sample) == [0, 0xFFFFFFFF, 0xFFFFFFFF]

    print("dsp: ideal oscillator and integral")
    c, s = nco_ideal(np.array([0, 1 << 30, 1 << 31]))
    assert np.allclose(c, [32767, 0, -32767], atol=1e-9)
    assert np.allclose(s, [0, 32767, 0], atol=1e-9)
    i_sum, q_sum = integrate_ideal([2, 3], [1.0, 2.0], [0.5, -1.0])
    assert i_sum == 8.0 and q_sum == 2.0
    assert integral_tolerance(8) == 8 << 16

    print("dsp: discriminator rule")
    assert discriminate(-3, 0, 1, 1, 0, -3, -2) == (True, False)
    assert discriminate(-3, 0, 1, 1, 0, -2, -3) == (False, True)
    assert discriminate(1 << 47, 0, 0, 1, 0, (1 << 23) - 2, (1 << 23) - 1) == (True, False)
    assert discriminate(-(1 << 47), 0, 31, 1, 0, -(1 << 23) - 1, -(1 << 23)) == (True, False)
    assert discriminate(1 << 40, -(1 << 40), 24, -(1 << 17), (1 << 17) - 1, 0, 0) == (False, False)
    assert to_signed(0x20000, 18) == -(1 << 17)

    print("dsp: player")
    assert player_ideal(1 << 15, 0, 100.0, 5.0) == 100.0

    print("dsp: SFDR of a clean and a spurred tone")
    n = np.arange(8192)
    c, s = nco_ideal(nco_phase(n, 0x12345679, 0))
    clean = sfdr_dbc(np.round(c) + 1j * np.round(s))
    spur_c, _ = nco_ideal(nco_phase(n, -0x0C000001, 0))
    spurred = np.round(c) + 1e-3 * spur_c
    figure = sfdr_dbc(spurred)
    print(f"dsp: clean {clean:.1f} dBc, spur at -60 dBc measured {figure:.1f} dBc")
    assert clean > 100.0
    assert abs(figure - 60.0) < 0.5


if __name__ == "__main__":
    _self_test()
    print("dsp: self-test passed")
