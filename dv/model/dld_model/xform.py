# ============================================================================
# xform.py : transform engine data order and reference passes
# ============================================================================
"""The engine computes a 3,780-point DFT as 60 x 63 by Cooley-Tukey, with
n = 60 n1 + n2 on input and X[k1 + 63 k2] left at location 60 k1 + k2. The
inverse takes that order and returns natural order. The fixed-point passes
follow the engine's specification and are added here when it is written."""

import numpy as np

N      = 3780
N1     = 63     # inner transform of pass A, stride 60
N2     = 60     # inner transform of pass B, contiguous


def output_location(k):
    """Buffer location that holds carrier k after a forward transform."""
    k = np.asarray(k)
    return 60 * (k % 63) + k // 63


def location_carrier(location):
    location = np.asarray(location)
    return location // 60 + 63 * (location % 60)


def forward_order(x):
    """Forward DFT left in the engine's output order."""
    spectrum = np.fft.fft(x)
    out = np.empty(N, dtype=complex)
    out[output_location(np.arange(N))] = spectrum
    return out


def inverse_from_order(buffer):
    """Inverse DFT of a buffer in output order, natural order out, with the
    engine's convention of no 1/N factor."""
    spectrum = np.asarray(buffer)[output_location(np.arange(N))]
    return np.fft.ifft(spectrum) * N


def forward_passes(x):
    """Pass A (63 points at stride 60, twiddles) then pass B (60 contiguous
    points), float, in place in one buffer."""
    buffer = np.asarray(x, dtype=complex).copy()
    n2 = np.arange(N2)
    k1 = np.arange(N1)

    # Pass A: group n2 holds x[60 n1 + n2], written back at 60 k1 + n2
    groups = buffer.reshape(N1, N2)
    inner = np.fft.fft(groups, axis=0)
    inner *= np.exp(-2j * np.pi * np.outer(k1, n2) / N)
    buffer = inner.reshape(-1)

    # Pass B: contiguous group k1 of 60 points, X[k1 + 63 k2] at 60 k1 + k2
    groups = buffer.reshape(N1, N2)
    return np.fft.fft(groups, axis=1).reshape(-1)


def sqnr_db(reference, result):
    error = np.asarray(result) - np.asarray(reference)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))
