#!/usr/bin/env python3
"""Compare the model's missing transverse energy with the double-precision vector sum."""

import argparse
import ctypes
import sys
from pathlib import Path

import numpy as np

from model_library import compile_model

ROOT = Path(__file__).resolve().parent.parent.parent
ROWS = 62
MAX_LINKS = 16
FRAME_WORDS = 66
GEN_MODES = 13
U64P = np.ctypeslib.ndpointer(np.uint64, flags="C_CONTIGUOUS")
U32P = np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS")
I32P = np.ctypeslib.ndpointer(np.int32, flags="C_CONTIGUOUS")


def build_library(build_dir, model_dir):
    lib = compile_model(build_dir, "libbpf_check_met.so", [ROOT / "dv" / "gen" / "bpf_gen.c"],
                        model_dir)
    signatures = {
        "bpf_model_init": (None, [ctypes.c_int]),
        "bpf_model_met": (None, [ctypes.c_int, U32P, I32P, ctypes.POINTER(ctypes.c_uint),
                                 ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_uint)]),
        "bpf_model_event_direct": (None, [U64P, ctypes.c_ulonglong, U32P, U64P]),
        "bpf_model_event_objects": (None, [U64P]),
        "bpf_gen_init": (None, [ctypes.c_int, ctypes.c_int]),
        "bpf_gen_event": (ctypes.c_int, [ctypes.c_int, U64P]),
    }
    for name, (result, arguments) in signatures.items():
        function = getattr(lib, name)
        function.restype = result
        function.argtypes = arguments
    return lib


def model_met(lib, pt, phi):
    pt = np.ascontiguousarray(pt, dtype=np.uint32)
    phi = np.ascontiguousarray(phi, dtype=np.int32)
    met, direction, scalar = ctypes.c_uint(), ctypes.c_int(), ctypes.c_uint()
    lib.bpf_model_met(len(pt), pt, phi, ctypes.byref(met), ctypes.byref(direction),
                      ctypes.byref(scalar))
    return met.value, direction.value, scalar.value


class Bounds:
    """Worst ratio of each error to its bound, and the cases over a bound."""

    def __init__(self):
        self.events = 0
        self.directions = 0
        self.worst_magnitude = (0.0, None)
        self.worst_direction = (0.0, None)
        self.failures = []

    def check(self, lib, pt, phi, source):
        pt = np.asarray(pt, dtype=np.int64)
        phi = np.asarray(phi, dtype=np.int64)
        met, direction, scalar = model_met(lib, pt, phi)
        if scalar != int(pt.sum()):
            self.failures.append(f"{source}: scalar sum {scalar}, expected {int(pt.sum())}")
        angle = phi * np.pi / 720.0
        x = -np.sum(pt * np.cos(angle))
        y = -np.sum(pt * np.sin(angle))
        length = float(np.hypot(x, y))

        # The word holds at most 65535, so a longer vector is compared with that
        bound = 2.0 + scalar / 65536.0
        ratio = abs(met - min(length, 65535.0)) / bound
        self.events += 1
        if ratio > self.worst_magnitude[0]:
            self.worst_magnitude = (ratio, source)
        if ratio > 1.0:
            self.failures.append(f"{source}: magnitude {met}, length {length:.3f}, bound "
                                 f"{bound:.3f}")

        if length >= 32.0 and length >= scalar / 64.0:
            expected = np.arctan2(y, x) * 720.0 / np.pi
            miss = abs(direction - expected) % 1440.0
            miss = min(miss, 1440.0 - miss)
            self.directions += 1
            if miss > self.worst_direction[0]:
                self.worst_direction = (miss, source)
            if miss > 1.0:
                self.failures.append(f"{source}: direction {direction}, angle {expected:.3f}")


def random_events(rng, bounds, lib, count):
    for event in range(count):
        size = int(rng.integers(0, 129))
        mix = rng.random(size)
        pt = np.where(mix < 0.5, rng.integers(0, 256, size),
                      np.where(mix < 0.8, rng.integers(0, 4096, size),
                               rng.integers(0, 65536, size)))
        phi = rng.integers(-720, 720, size)
        bounds.check(lib, pt, phi, f"random event {event}")


def cancelling_events(rng, bounds, lib, count):
    """Many candidates at full pT spread so that their sum nearly cancels."""
    for event in range(count):
        groups = int(rng.integers(2, 9))
        per_group = 126 // groups
        start = int(rng.integers(-720, 720))
        phi = [(start + round(1440 * g / groups) + int(rng.integers(-2, 3)) + 720) % 1440 - 720
               for g in range(groups) for _ in range(per_group)]
        pt = [65535] * len(phi)
        extra = int(rng.integers(0, 3))
        pt += [int(rng.integers(0, 200)) for _ in range(extra)]
        phi += [int(rng.integers(-720, 720)) for _ in range(extra)]
        bounds.check(lib, pt, phi, f"cancelling event {event} ({groups} groups)")


def review_case(bounds, lib):
    phi = [715, -245, 235] * 42 + [0]
    pt = [65535] * 126 + [33]
    bounds.check(lib, pt, phi, "review cancelling case")
    met, direction, scalar = model_met(lib, pt, phi)
    angle = np.array(phi) * np.pi / 720.0
    length = np.hypot(np.dot(pt, np.cos(angle)), np.dot(pt, np.sin(angle)))
    print(f"check_met: review cancelling case, magnitude {met} direction {direction}, "
          f"length {length:.3f}, bound {2 + scalar / 65536:.3f}")


def generator_events(bounds, lib, seed, count):
    """Events of the project's generator, from their output ranks, against the objects link."""
    tag = np.zeros(4, dtype=np.uint32)
    words = np.zeros(2 * FRAME_WORDS, dtype=np.uint64)
    objects = np.zeros(FRAME_WORDS, dtype=np.uint64)
    mismatches = []
    candidates = 0
    for large in (0, 1):
        lib.bpf_model_init(large)
        lib.bpf_gen_init(large, seed)
        for event in range(count):
            payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
            lib.bpf_gen_event(event % GEN_MODES, payload)
            lib.bpf_model_event_direct(payload, 0, tag, words)
            lib.bpf_model_event_objects(objects)
            ranks = [int(words[link * FRAME_WORDS + 1 + i]) for i in range(64) for link in (0, 1)]
            valid = [w for w in ranks if w >> 63]
            candidates += len(valid)
            pt = [w >> 47 & 0xFFFF for w in valid]
            phi = [((w >> 25 & 0x7FF) ^ 0x400) - 0x400 for w in valid]
            source = f"generator {'large' if large else 'small'} event {event}"
            bounds.check(lib, pt, phi, source)
            met, direction, scalar = model_met(lib, pt, phi)
            word = (met << 48 | (direction & 0x7FF) << 37 | min(scalar, 1048575))
            if int(objects[0]) != word:
                mismatches.append(f"{source}: objects word 0 0x{int(objects[0]):016x}, "
                                  f"expected 0x{word:016x}")
    if candidates == 0:
        mismatches.append("the generator events gave no candidates")
    print(f"check_met: {candidates} candidates in generator events")
    return mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "weights")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=3000)
    parser.add_argument("--model", type=Path, default=ROOT / "dv" / "model",
                        help="folder of the model sources, for a modified copy")
    options = parser.parse_args()

    lib = build_library(options.build.resolve(), options.model.resolve())
    rng = np.random.default_rng(options.seed)
    bounds = Bounds()
    random_events(rng, bounds, lib, options.events)
    cancelling_events(rng, bounds, lib, options.events // 3)
    review_case(bounds, lib)
    mismatches = generator_events(bounds, lib, options.seed, options.events // 10)

    magnitude, magnitude_case = bounds.worst_magnitude
    direction, direction_case = bounds.worst_direction
    print(f"check_met: {bounds.events} events, {bounds.directions} with a direction bound")
    print(f"check_met: worst magnitude error {magnitude:.3f} of its bound ({magnitude_case})")
    print(f"check_met: worst direction error {direction:.3f} phi units ({direction_case})")
    failures = bounds.failures + mismatches
    if bounds.events == 0 or bounds.directions == 0:
        failures.append("nothing was checked")
    for failure in failures[:20]:
        print(f"FAIL check_met: {failure}")
    if failures:
        print(f"FAIL check_met: {len(failures)} failures")
        return 1
    print("PASS check_met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
