#!/usr/bin/env python3
"""Compare the model's fixed-point pile-up terms and weights with double precision."""

import argparse
import ctypes
import math
import sys
from pathlib import Path

import numpy as np

from model_library import compile_model

ROOT = Path(__file__).resolve().parent.parent.parent
BOUND = 1 / 256
TERM_BOUND = 3e-4
TIE_MARGIN = 1e-6

erf = np.vectorize(math.erf, otypes=[float])


def build_library(build_dir):
    model = compile_model(build_dir, "libbpf_model.so")
    model.bpf_model_pu_weight.restype = ctypes.c_int
    model.bpf_model_pu_weight.argtypes = [
        ctypes.c_int, ctypes.POINTER(ctypes.c_uint), ctypes.POINTER(ctypes.c_uint), ctypes.c_int,
        ctypes.c_uint, ctypes.POINTER(ctypes.c_longlong)]
    model.bpf_model_table.restype = ctypes.c_uint
    model.bpf_model_table.argtypes = [ctypes.c_int, ctypes.c_int]
    model.bpf_model_pu_terms.restype = None
    model.bpf_model_pu_terms.argtypes = [
        ctypes.c_int, np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS"),
        np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS"),
        np.ctypeslib.ndpointer(np.uint64, flags="C_CONTIGUOUS")]
    return model


def inverse_tables():
    """T and K from their formulas, with the distance of each value to a rounding step."""
    n = 8192.0 + 128.0 * np.arange(64)
    chord = 2.0**27 * (n**-0.5 - (n + 128) ** -0.5) ** 2
    t_value = 2.0**27 / n - chord / 2
    k_value = 2.0**27 / n - 2.0**27 / (n + 128)
    t_margin = np.abs(t_value - np.round(t_value)).min()
    k_margin = np.abs(k_value - np.floor(k_value) - 0.5).min()
    table_t = np.floor(t_value).astype(np.int64)
    table_k = np.floor(k_value + 0.5).astype(np.int64)
    return table_t, table_k, t_margin, k_margin


def bit_length(values):
    """Bit length of positive integers below 2^53."""
    return np.frexp(values.astype(float))[1].astype(np.int64)


def terms(p, d, table_t, table_k):
    """Step 2 for p of 1 to 4095 and d of 16 to 8403, with the mantissas for their range checks."""
    p2 = p * p
    c = bit_length(p2)
    rounded = ((p2 << 14) + (1 << c)) >> (c + 1)
    b = bit_length(d)
    mantissa = d << (14 - b)
    index = (mantissa >> 7) & 63
    fraction = mantissa & 127
    inverse = table_t[index] - ((table_k[index] * fraction) >> 7)
    return ((rounded * inverse) >> 10) << (c - b + 15), rounded, mantissa, inverse


def check_terms(model):
    """Tables against the model's, then every term against the model's and against P2 / d."""
    failures = []
    table_t, table_k, t_margin, k_margin = inverse_tables()
    model_t = np.array([model.bpf_model_table(0, i) for i in range(64)], dtype=np.int64)
    model_k = np.array([model.bpf_model_table(3, i) for i in range(64)], dtype=np.int64)
    print(f"tables: T {table_t[0]} to {table_t[63]}, K {table_k[0]} to {table_k[63]}, "
          f"T at least {t_margin:.4f} from an integer, K at least {k_margin:.5f} from a tie")
    if t_margin < TIE_MARGIN or k_margin < TIE_MARGIN:
        failures.append("a T or K entry lies within 10^-6 of its rounding step")
    if not np.array_equal(model_t, table_t) or not np.array_equal(model_k, table_k):
        failures.append("the model's T or K differs from the formulas")

    p = np.arange(4096, dtype=np.int64)
    worst = 0.0
    worst_case = None
    mismatches = 0
    checked = 0
    rounded_range = [8192, 0]
    mantissa_range = [16384, 0]
    inverse_range = [16384, 0]
    for start in range(16, 8404, 512):
        d = np.arange(start, min(start + 512, 8404), dtype=np.int64)
        grid_p, grid_d = (array.ravel() for array in np.meshgrid(p, d))
        model_terms = np.empty(grid_p.size, dtype=np.uint64)
        model.bpf_model_pu_terms(grid_p.size, grid_p.astype(np.uint32), grid_d.astype(np.uint32),
                                 model_terms)
        nonzero = grid_p > 0
        checked += grid_p.size
        term, rounded, mantissa, inverse = terms(grid_p[nonzero], grid_d[nonzero], table_t,
                                                 table_k)
        mismatches += int(np.count_nonzero(model_terms[nonzero].astype(np.int64) != term))
        mismatches += int(np.count_nonzero(model_terms[~nonzero]))
        rounded_range = [min(rounded_range[0], rounded.min()), max(rounded_range[1], rounded.max())]
        mantissa_range = [min(mantissa_range[0], mantissa.min()),
                          max(mantissa_range[1], mantissa.max())]
        inverse_range = [min(inverse_range[0], inverse.min()), max(inverse_range[1], inverse.max())]

        # Terms stay below 2^52, so doubles hold them and P2 / d x 2^31 to within 2^-53
        exact = grid_p[nonzero].astype(float) ** 2 / grid_d[nonzero] * 2.0**31
        error = np.abs(term - exact) / exact
        at = int(np.argmax(error))
        if error[at] > worst:
            worst = float(error[at])
            worst_case = (int(grid_p[nonzero][at]), int(grid_d[nonzero][at]), int(term[at]),
                          exact[at])

    # dr2 below 16 counts as 16
    low_p = np.repeat(p, 16)
    low_dr2 = np.tile(np.arange(16, dtype=np.int64), 4096)
    low_terms = np.empty(low_p.size, dtype=np.uint64)
    model.bpf_model_pu_terms(low_p.size, low_p.astype(np.uint32), low_dr2.astype(np.uint32),
                             low_terms)
    at_16 = np.empty(4096, dtype=np.uint64)
    model.bpf_model_pu_terms(4096, p.astype(np.uint32), np.full(4096, 16, dtype=np.uint32), at_16)
    mismatches += int(np.count_nonzero(low_terms != np.repeat(at_16, 16)))

    print(f"terms: {checked} of p 0 to 4095 and d 16 to 8403, R {rounded_range[0]} to "
          f"{rounded_range[1]}, M {mantissa_range[0]} to {mantissa_range[1]}, "
          f"V {inverse_range[0]} to {inverse_range[1]}, {mismatches} differences from the model")
    p_worst, d_worst, term_worst, exact_worst = worst_case
    print(f"worst term error {worst:.3e} (bound {TERM_BOUND:.0e}) at p {p_worst}, d {d_worst}: "
          f"{term_worst} against {exact_worst:.1f}")
    if checked != 4096 * 8388:
        failures.append(f"{checked} terms checked instead of {4096 * 8388}")
    if mismatches:
        failures.append(f"{mismatches} model terms differ from step 2")
    if rounded_range[0] < 4096 or rounded_range[1] > 8191:
        failures.append("R leaves 4096 to 8191")
    if mantissa_range[0] < 8192 or mantissa_range[1] > 16382:
        failures.append("M leaves 8192 to 16382")
    if inverse_range[0] < 8193 or inverse_range[1] > 16383:
        failures.append("V leaves 8193 to 16383")
    if worst > TERM_BOUND:
        failures.append(f"term error {worst:.3e} above {TERM_BOUND:.0e}")
    return failures


def wrap(phi):
    return (phi + 720) % 1440 - 720


def neighbours(region_tracks, eta, phi):
    """Kept tracks within dR < 0.4 of a neutral, as the integer inputs of the weight."""
    deta = region_tracks["eta"] - eta
    dphi = wrap(region_tracks["phi"] - phi)
    dr2 = deta * deta + dphi * dphi
    near = (np.abs(deta) <= 91) & (np.abs(dphi) <= 91) & (dr2 <= 8403)
    return region_tracks["pt"][near], dr2[near]


def reference_weight(pt, dr2, median, invrms):
    """Double-precision weight: erf(t / sqrt 2) with t from alpha = ln(sum P2 / d)."""
    if len(pt) == 0:
        return 0.0, None
    p = np.minimum(pt, 4095).astype(float)
    d = np.maximum(dr2, 16).astype(float)
    alpha = math.log(np.sum(p * p / d))
    t = (alpha - median / 2**16) * invrms / 2**14
    return (float(erf(t / math.sqrt(2))) if t > 0 else 0.0), alpha


def generate_region(rng):
    """One region's kept tracks, core and halo, over its extended area."""
    count = int(rng.integers(1, 33))
    soft = rng.random() < 0.7
    pt = rng.exponential(12 if soft else 200, count).astype(np.int64) + 1
    return {
        "pt": np.minimum(pt, 65535),
        "eta": rng.integers(-300, 300, count),
        "phi": wrap(rng.integers(-332, 332, count)),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "model")
    parser.add_argument("--regions", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    model = build_library(options.build.resolve())
    failures = check_terms(model)

    rng = np.random.default_rng(options.seed)
    checked = 0
    nonzero = 0
    violations = 0
    worst = 0.0
    worst_case = None

    for region in range(options.regions):
        tracks = generate_region(rng)
        for _ in range(36):
            # Neutrals placed near tracks, so most have neighbours
            anchor = int(rng.integers(0, len(tracks["pt"])))
            eta = int(tracks["eta"][anchor] + rng.integers(-60, 61))
            phi = int(wrap(tracks["phi"][anchor] + rng.integers(-60, 61)))
            pt, dr2 = neighbours(tracks, eta, phi)
            if len(pt) == 0:
                continue
            alpha = math.log(np.sum(np.minimum(pt, 4095) ** 2 / np.maximum(dr2, 16)))

            # Median near alpha for the steep part of erf, or anywhere in a wide range
            if rng.random() < 0.6:
                median = int(round(alpha * 2**16)) + int(rng.integers(-16384, 16385))
            else:
                median = int(rng.integers(-20 * 2**16, 30 * 2**16))
            median = max(min(median, 2**23 - 1), -(2**23))
            invrms = int(rng.integers(0, 65536)) if rng.random() < 0.5 else int(
                rng.integers(0x800, 0x8000))

            count = len(pt)
            pt_array = (ctypes.c_uint * count)(*[int(x) for x in pt])
            dr2_array = (ctypes.c_uint * count)(*[int(x) for x in dr2])
            model_alpha = ctypes.c_longlong(0)
            weight = model.bpf_model_pu_weight(count, pt_array, dr2_array, median, invrms,
                                               ctypes.byref(model_alpha))
            expected, _ = reference_weight(pt, dr2, median, invrms)
            error = abs(weight / 256 - expected)
            checked += 1
            nonzero += weight != 0
            if error > worst:
                worst = error
                worst_case = (region, count, median, invrms, weight, expected,
                              model_alpha.value / 2**16, alpha)
            if error > BOUND:
                violations += 1
                if violations <= 10:
                    print(f"violation: region {region} neighbours {count} median {median} "
                          f"invrms {invrms}: model {weight}/256, erf {expected:.6f}")

    print(f"checked {checked} neutrals ({nonzero} with a non-zero weight) in {options.regions} "
          f"regions")
    print(f"worst error {worst:.6f} (bound {BOUND:.6f})")
    if worst_case:
        region, count, median, invrms, weight, expected, model_alpha, alpha = worst_case
        print(f"worst case: region {region}, {count} neighbours, median {median}, invrms {invrms},"
              f" model {weight}/256 against {expected:.6f}, alpha {model_alpha:.6f} against "
              f"{alpha:.6f}")
    if checked == 0 or violations:
        failures.append(f"{violations} weights beyond {BOUND:.6f} in {checked} neutrals")
    for failure in failures:
        print(f"FAIL pu_weight_numpy: {failure}")
    if failures:
        return 1
    print("PASS pu_weight_numpy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
