#!/usr/bin/env python3
# ============================================================================
# rtl_digest.py : source digest of one synthesized module
# ============================================================================

import argparse
import hashlib
import pathlib
import re
import sys

INSTANCE = re.compile(r"^\s*(jx_\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.MULTILINE)


def file_list(path):
    defines = []
    sources = {}
    for line in path.read_text().split():
        if line.startswith("+define+"):
            defines.append(line)
        elif line.endswith(".v"):
            sources[pathlib.Path(line).stem] = pathlib.Path(line)
    return defines, sources


# One module per file, so the module name gives its file
def reached_files(top, sources, include_dir):
    files = []
    pending = [top]
    seen = set()
    while pending:
        module = pending.pop()
        if module in seen:
            continue
        seen.add(module)
        if module not in sources:
            raise SystemExit(f"rtl_digest: no file for module {module}")
        path = sources[module]
        text = path.read_text()
        files.append(path)
        for name in INCLUDE.findall(text):
            header = include_dir / name
            if not header.is_file():
                raise SystemExit(f"rtl_digest: include {name} not found")
            if header not in files:
                files.append(header)
        pending.extend(name for name in INSTANCE.findall(text) if name in sources)
    return sorted(files)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True, type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("extra", nargs="*", type=pathlib.Path)
    args = parser.parse_args()

    defines, sources = file_list(args.filelist)
    files = reached_files(args.top, sources, args.filelist.parent)
    print(f"module  {args.top}")
    print(f"defines {' '.join(defines)}")
    for path in files + args.extra:
        digest = hashlib.sha256(path.read_bytes()).hexdigest()
        print(f"{digest}  {path}")


if __name__ == "__main__":
    sys.exit(main())
