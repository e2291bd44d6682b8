#!/usr/bin/env python3
"""Compare the model's fixed-point pile-up weights with erf in double precision."""

import argparse
import ctypes
import math
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
SOURCES = ["bpf_model_tables.c", "bpf_model_event.c", "bpf_model_front.c", "bpf_model_selftest.c"]
BOUND = 1 / 256

erf = np.vectorize(math.erf, otypes=[float])


def build_library(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libbpf_model.so"
    command = ["gcc", "-std=c11", "-O2", "-shared", "-fPIC", "-o", str(library)]
    command += [str(ROOT / "dv" / "model" / name) for name in SOURCES] + ["-lm"]
    subprocess.run(command, check=True)
    model = ctypes.CDLL(str(library))
    model.bpf_model_pu_weight.restype = ctypes.c_int
    model.bpf_model_pu_weight.argtypes = [
        ctypes.c_int, ctypes.POINTER(ctypes.c_uint), ctypes.POINTER(ctypes.c_uint), ctypes.c_int,
        ctypes.c_uint, ctypes.POINTER(ctypes.c_longlong)]
    return model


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
        print(f"FAIL pu_weight_numpy: {violations} violations")
        return 1
    print("PASS pu_weight_numpy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
