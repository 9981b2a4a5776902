#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, "dv")
import mutants  # noqa: E402


def main():
    ident, file_list, copy = sys.argv[1:]
    rows = [row for row in mutants.read_table() if row["id"] == ident]
    if len(rows) != 1:
        sys.exit(f"{ident}: not exactly one row in {mutants.TABLE}")
    if not mutants.apply(rows[0], copy):
        sys.exit(f"{ident}: its line is gone from {rows[0]['file']}")

    # The list names files from the source root, so point it at the copy.
    with open(file_list) as handle:
        names = [line.strip() for line in handle if line.strip()]
    with open(os.path.join(copy, os.path.basename(file_list)), "w") as handle:
        handle.writelines(os.path.join(copy, name) + "\n" for name in names)


if __name__ == "__main__":
    main()
