#!/usr/bin/env python3
"""Read the project's .f file lists.

  filelist.py check LIST..        every file a list names exists (exit 1 if not)
  filelist.py flatten LIST OUT    write OUT: one flat list, absolute paths
  filelist.py files LIST          print the source files, one a line

Format (a subset that the linters, the simulator and synthesis all read):
'//' starts a comment; '-f F' includes F with paths relative to the
current folder (the repository root), '-F F' relative to F's folder;
'+incdir+D', '-I D' / '-ID', '-v F', '-y D', '+define+...', '-D...' pass
through; any other word is a source file.
"""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def _words(path):
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            line = line.split("//", 1)[0]
            yield from line.split()


def walk(path, base=None, seen=None):
    """Yield (kind, value, origin) for every entry, lists followed."""
    seen = seen if seen is not None else []
    apath = os.path.abspath(os.path.join(base or ROOT, path))
    if apath in seen:
        raise SystemExit(f"filelist: {path} includes itself")
    if not os.path.isfile(apath):
        yield ("missing", apath, path)
        return
    seen = seen + [apath]
    words = list(_words(apath))
    i = 0
    while i < len(words):
        w = words[i]
        if w in ("-f", "-F", "-v", "-y", "-I"):
            if i + 1 >= len(words):
                raise SystemExit(f"filelist: {path}: {w} without an argument")
            arg = words[i + 1]
            i += 2
            if w == "-f":
                yield from walk(arg, ROOT, seen)
            elif w == "-F":
                yield from walk(arg, os.path.dirname(apath), seen)
            else:
                full = os.path.join(ROOT, arg)
                kind = {"-v": "lib", "-y": "libdir", "-I": "incdir"}[w]
                ok = os.path.isdir(full) if kind != "lib" else os.path.isfile(full)
                yield (kind if ok else "missing", os.path.abspath(full), arg)
            continue
        i += 1
        if w.startswith("+incdir+"):
            for d in w[len("+incdir+"):].split("+"):
                if d:
                    full = os.path.abspath(os.path.join(ROOT, d))
                    yield ("incdir" if os.path.isdir(full) else "missing", full, d)
        elif w.startswith("-I") and len(w) > 2:
            full = os.path.abspath(os.path.join(ROOT, w[2:]))
            yield ("incdir" if os.path.isdir(full) else "missing", full, w[2:])
        elif w.startswith("+") or w.startswith("-"):
            yield ("option", w, w)
        else:
            full = os.path.abspath(os.path.join(ROOT, w))
            yield ("file" if os.path.isfile(full) else "missing", full, w)


def main(argv):
    if len(argv) < 2:
        print(__doc__)
        return 2
    cmd = argv[1]
    if cmd == "check":
        missing = []
        for lst in argv[2:]:
            missing += [(lst, orig) for kind, _, orig in walk(lst) if kind == "missing"]
        for lst, orig in missing:
            print(f"MISSING: {orig} (named in {lst} or a list it includes)", file=sys.stderr)
        if missing:
            print(f"filelist: {len(missing)} missing file(s); this check cannot run", file=sys.stderr)
            return 1
        return 0
    if cmd == "flatten" and len(argv) == 4:
        out = []
        bad = []
        for kind, val, orig in walk(argv[2]):
            if kind == "missing":
                bad.append(orig)
            elif kind == "file":
                out.append(val)
            elif kind == "lib":
                out.append(f"-v {val}")
            elif kind == "libdir":
                out.append(f"-y {val}")
            elif kind == "incdir":
                out.append(f"+incdir+{val}")
            else:
                out.append(val)
        if bad:
            for b in bad:
                print(f"MISSING: {b}", file=sys.stderr)
            return 1
        with open(argv[3], "w", encoding="utf-8") as fh:
            fh.write("\n".join(out) + "\n")
        return 0
    if cmd == "files" and len(argv) == 3:
        for kind, val, orig in walk(argv[2]):
            if kind in ("file", "missing"):
                print(os.path.relpath(val, ROOT))
        return 0
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
