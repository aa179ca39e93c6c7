# Runs in copies of the tree

import os
import shutil
import signal
import subprocess
import time

COPIED = ["rtl", "dv", "tools", "lint", "syn", "pnr", "formal", "Makefile"]


def child_environment():
    """Environment for a nested make, free of the calling make's job server and flags."""
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def copy_tree(source, target):
    """Copy the folders and files that a build needs; a missing one is an error."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        path = source / name
        if path.is_dir():
            shutil.copytree(path, target / name, ignore=ignore, symlinks=True)
        elif path.is_file():
            shutil.copy2(path, target / name)
        else:
            raise FileNotFoundError(f"{name} is missing from {source}")


def run_command(command, folder, limit, log):
    """Run a command in its own process group; return (exit code or None on time-out, seconds)."""
    start = time.monotonic()
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                               env=child_environment(), start_new_session=True)
    try:
        code = process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        code = None
    return code, time.monotonic() - start
