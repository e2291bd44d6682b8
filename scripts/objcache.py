"""Object store for the C++ compiles of Verilator's makefiles, used through OBJCACHE."""

import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
from pathlib import Path

# Compiler options that take the next word as their value
VALUE_OPTIONS = {"-o", "-x", "-include", "-MF", "-MT", "-MQ", "-I", "-D", "-U", "-isystem"}


def compile_cached(store, command, pch=False, lock=False, outside_only=False, by_name=False):
    """Compile one object, or copy it from an identical earlier compile in the store.

    The key is the compiler, its words and the preprocessed source, which holds every header and
    macro. The options are those of the two callers:

    pch           Precompiled headers and the compiles that include one are shared as well. The
                  header is not in the preprocessed text, so the bytes of the one named go into
                  the key.
    lock          The first compile of a key runs and the others with that key wait for its
                  object instead of compiling it beside it.
    outside_only  Only sources given by an absolute path outside the current folder are shared.
                  The generated model files then compile as they are, because no two builds
                  share them and the large ones would pay for the preprocessing.
    by_name       A source is keyed on its file name, so that copies of the tree share objects.
    """
    args = command[1:]
    sources = [word for index, word in enumerate(args)
               if not word.startswith("-") and (index == 0 or args[index - 1] not in VALUE_OPTIONS)]
    compiles = "-c" in args or (pch and "c++-header" in args)
    if not compiles or "-E" in args or len(sources) != 1 or ("-include" in args and not pch):
        os.execvp(command[0], command)
    source = sources[0]
    if outside_only and (not os.path.isabs(source) or Path(source).is_relative_to(Path.cwd())):
        os.execvp(command[0], command)
    output = args[args.index("-o") + 1] if "-o" in args else Path(source).with_suffix(".o").name
    store = Path(store)
    store.mkdir(parents=True, exist_ok=True)

    # Preprocess, writing the dependency file that the compile would write
    words = [word for index, word in enumerate(args)
             if word not in ("-c", "-o") and (index == 0 or args[index - 1] != "-o")]
    depend = Path(output).with_suffix(".d") if "-MMD" in args or "-MD" in args else None
    scratch = store / f"{os.getpid()}.d"
    if depend:
        words += ["-MF", str(scratch), "-MQ", output]
    words += ["-E", "-P"] + (["-fpch-preprocess"] if pch else [])
    preprocessed = subprocess.run([command[0], *words], capture_output=True, check=False)

    # Key
    key = hashlib.sha256()
    key.update(json.dumps([shutil.which(command[0]) or command[0]] + [
        Path(word).name if word == output or (by_name and word == source) else word
        for word in args]).encode())
    key.update(preprocessed.stdout)
    if pch:
        try:
            for header in re.findall(rb'^#pragma GCC pch_preprocess "([^"]+)"',
                                     preprocessed.stdout, re.M):
                key.update(Path(header.decode()).read_bytes())
        except OSError:
            preprocessed.returncode = 1
    if preprocessed.returncode != 0:
        scratch.unlink(missing_ok=True)
        if pch:
            return plain_header_compile(command, subprocess.run(command, check=False).returncode,
                                        "compiled")[0]
        os.execvp(command[0], command)
    entry = store / key.hexdigest()

    # Copy or compile
    if lock:
        with open(f"{entry}.lock", "w") as held:
            fcntl.flock(held, fcntl.LOCK_EX)
            outcome, code = copy_or_compile(entry, command, output)
    else:
        outcome, code = copy_or_compile(entry, command, output)
    if code != 0 and pch:
        code, outcome = plain_header_compile(command, code, outcome)
    if depend and outcome == "copied":
        os.replace(scratch, depend)
    else:
        scratch.unlink(missing_ok=True)
    with open(store / "log", "a") as log:
        log.write(f"{outcome} {Path.cwd() / output}\n")
    return code


def plain_header_compile(command, code, outcome):
    """GCC rejected a shared precompiled header as invalid in one CI run and then stopped on the
    missing text of the name given to -include. A failed compile is then run once more from the
    plain header that Verilator wrote (__pch.h without .fast or .slow), which only costs time."""
    if code == 0 or "-include" not in command:
        return code, outcome
    place = command.index("-include") + 1
    header = re.sub(r"\.(fast|slow)$", "", command[place])
    if header == command[place] or not Path(header).exists():
        return code, outcome
    return subprocess.run(command[:place] + [header] + command[place + 1:],
                          check=False).returncode, "recompiled"


def copy_or_compile(entry, command, output):
    """Copy the stored object, or compile and store it. A failed compile stores nothing."""
    if entry.exists():
        shutil.copyfile(entry, output)
        return "copied", 0
    code = subprocess.run(command, check=False).returncode
    if code == 0 and Path(output).exists():
        partial = entry.with_name(f"{entry.name}.{os.getpid()}")
        shutil.copyfile(output, partial)
        os.replace(partial, entry)
    return "compiled", code
