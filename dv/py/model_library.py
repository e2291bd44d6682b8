"""Build the C reference model, with any extra sources, as a shared library for ctypes."""

import ctypes
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
MODEL_SOURCES = ["bpf_model_tables.c", "bpf_model_event.c", "bpf_model_objects.c",
                 "bpf_model_front.c", "bpf_model_selftest.c"]


def compile_model(build_dir, name, extra_sources=(), model_dir=ROOT / "dv" / "model"):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / name
    command = ["gcc", "-std=c11", "-D_DEFAULT_SOURCE", "-O2", "-shared", "-fPIC", "-o",
               str(library)]
    command += [str(model_dir / source) for source in MODEL_SOURCES]
    command += [str(source) for source in extra_sources] + ["-lm"]
    subprocess.run(command, check=True)
    return ctypes.CDLL(str(library))
