#!/usr/bin/env python3
import os
import shutil
import subprocess
import sys
import time


def rule_of(path):
    # target and dependencies of the first rule of a .d file written by the compiler
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    first = text.split("\n", 1)[0]
    if ":" not in first:
        return None, []
    target, dependencies = first.split(":", 1)
    return target.strip(), dependencies.split()


def same_inside(dependency, clean_dir, clean_root, copy_root):
    # a dependency outside the clean tree (the Verilator runtime, system headers) is shared
    path = os.path.normpath(os.path.join(clean_dir, dependency))
    inside = os.path.relpath(path, clean_root)
    if inside.startswith(".."):
        return True
    mine = os.path.join(copy_root, inside)
    if not os.path.isfile(path) or not os.path.isfile(mine):
        return False
    if os.path.getsize(path) != os.path.getsize(mine):
        return False
    with open(path, "rb") as first, open(mine, "rb") as second:
        return first.read() == second.read()


def reuse(output_dir, clean_root):
    # Every object and precompiled header of the clean build whose dependencies are the same bytes
    # in this copy is copied in. A one-line fault changes one or two generated files, so make
    # compiles those alone and links the rest.
    copy_root = os.getcwd()
    clean_dir = os.path.join(clean_root, output_dir)
    if os.path.isabs(output_dir) or not os.path.isdir(clean_dir):
        return
    headers, objects = [], []
    for name in sorted(os.listdir(clean_dir)):
        if not name.endswith(".d") or name.endswith("__ver.d"):
            continue
        target, dependencies = rule_of(os.path.join(clean_dir, name))
        if not target or not os.path.isfile(os.path.join(clean_dir, target)):
            continue
        if all(same_inside(dependency, clean_dir, clean_root, copy_root) for dependency in dependencies):
            for file in (target, name):
                shutil.copyfile(os.path.join(clean_dir, file), os.path.join(output_dir, file))
            (headers if target.endswith(".gch") else objects).append(target)

    # Copied files are made newer than the sources Verilator has just written, and every object
    # newer than the precompiled headers it depends on, so make takes them as up to date.
    for group in (headers, objects):
        time.sleep(0.05)
        for target in group:
            os.utime(os.path.join(output_dir, target))
    print(f"verilate.py: {len(headers)} precompiled headers and {len(objects)} objects reused from {clean_dir}")

    # A fault that renames Verilator's temporaries changes the model header, so every file of the
    # model compiles again. That build is made without the optimizer, which halves its time.
    if not headers:
        for name in os.listdir(output_dir):
            path = os.path.join(output_dir, name)
            if name.endswith(".mk") and "VM_USER_CFLAGS" in open(path).read():
                with open(path, "a") as handle:
                    handle.write("VM_USER_CFLAGS += -O0\n")


def main():
    arguments = sys.argv[1:]
    clean_root = os.environ.get("MUTANT_CLEAN_ROOT")
    if not clean_root:
        # Without a clean build to reuse, everything compiles, so the optimizer is turned off.
        arguments += ["-CFLAGS", "-O0"]
    code = subprocess.call([os.environ.get("MUTANT_VERILATOR", "verilator")] + arguments)
    if code == 0 and clean_root and "-Mdir" in arguments:
        reuse(arguments[arguments.index("-Mdir") + 1], os.path.abspath(clean_root))
    return code


if __name__ == "__main__":
    sys.exit(main())
