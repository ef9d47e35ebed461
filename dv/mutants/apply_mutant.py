#!/usr/bin/env python3
import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    lines = open(path).read().split("\n")
    number = line - 1
    if number >= len(lines) or lines[number].strip() != old:
        # the line moved: take the one line that still holds the drawn text
        matches = [index for index, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            sys.exit(1)
        number = matches[0]
    lines[number] = lines[number].replace(old, new, 1)
    open(path, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
