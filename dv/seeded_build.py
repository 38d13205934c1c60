"""Verilator build that starts from a copy of an earlier build of nearly the same sources."""
import filecmp
import os
import re
import shutil
import subprocess

# The generated makefile and its time stamps are copied with the objects. A file that Verilator
# writes again with the same text keeps its old time stamp, so make recompiles only the files
# that the change touched.
PATHS = re.compile(r"[^\s:\\]+")


def seed(base, obj, base_root, root):
    """Copy the build folder base to obj, with dependency paths moved from base_root to root."""
    shutil.rmtree(obj, ignore_errors=True)
    shutil.copytree(base, obj, symlinks=True)
    for name in os.listdir(obj):
        if not name.endswith(".d"):
            continue
        path = os.path.join(obj, name)
        with open(path) as handle:
            text = handle.read()

        def moved(match):
            word = match.group()
            if os.path.isabs(word) or os.path.exists(os.path.join(obj, word)):
                return word
            source = os.path.normpath(os.path.join(base, word))
            if not source.startswith(base_root + os.sep):
                return word
            return os.path.relpath(os.path.join(root, os.path.relpath(source, base_root)), obj)

        stat = os.stat(path)
        with open(path, "w") as handle:
            handle.write(PATHS.sub(moved, text))
        os.utime(path, ns=(stat.st_atime_ns, stat.st_mtime_ns))


def build(verilate, obj, base, base_root, root, make, log):
    """Verilate into a side folder, take over the changed files and run make in obj.

    verilate is the Verilator command without --build and without -Mdir; make is the list of
    arguments after 'make -C obj'. Returns the exit code, with all output in log.
    """
    seed(base, obj, base_root, root)
    for name in os.listdir(obj):
        if os.access(os.path.join(obj, name), os.X_OK) and os.path.isfile(os.path.join(obj, name)):
            os.remove(os.path.join(obj, name))
    side = obj + ".new"
    shutil.rmtree(side, ignore_errors=True)
    with open(log, "w") as handle:
        code = subprocess.run([*verilate, "-Mdir", side], cwd=root, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
        if code != 0:
            return code
        # The makefiles differ from the seed in the paths of the tree alone, so they keep their old
        # time stamps. A newer makefile would make every object of the runtime library out of date.
        changed = 0
        for name in os.listdir(side):
            target = os.path.join(obj, name)
            if os.path.exists(target) and filecmp.cmp(os.path.join(side, name), target, shallow=False):
                continue
            stamp = os.stat(target).st_mtime_ns if name.endswith(".mk") and os.path.exists(target) else None
            shutil.copy2(os.path.join(side, name), target)
            if stamp is not None:
                os.utime(target, ns=(stamp, stamp))
            else:
                changed += 1
        handle.write(f"seeded from {base}: {changed} generated files changed\n")
        handle.flush()
        shutil.rmtree(side, ignore_errors=True)
        return subprocess.run(["make", "-C", obj, *make], cwd=root, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
