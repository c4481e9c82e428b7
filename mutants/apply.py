#!/usr/bin/env python3
"""Apply one row of the mutant table to a copy of its RTL file.

The row's line is taken at its recorded number, or, if the file has moved it,
at the only line with the same text. Exits 2 when the line is gone.
usage: mutants/apply.py ID FILE
"""

import sys


def main():
    mutant_id, path = sys.argv[1], sys.argv[2]
    row = None
    for line in open("mutants/table.tsv"):
        fields = line.rstrip("\n").split("\t")
        if fields[0] == mutant_id:
            row = fields
    if row is None:
        sys.exit("no row %s in mutants/table.tsv" % mutant_id)
    number, old, new = int(row[2]), row[4], row[5]

    lines = open(path).read().split("\n")
    if not (number <= len(lines) and lines[number - 1].lstrip(" ") == old):
        matches = [index + 1 for index, text in enumerate(lines) if text.lstrip(" ") == old]
        if len(matches) != 1:
            print("GONE %s %s:%d" % (mutant_id, row[1], number))
            sys.exit(2)
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip(" "))]
    lines[number - 1] = indent + new
    open(path, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
