#!/usr/bin/env python3
# Apply one deliberate fault

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(
        description="Change the one line of a file that holds OLD, ignoring spacing.")
    parser.add_argument("--replace", choices=("line", "text"), default="line",
                        help="replace the whole line, keeping its indent (default), "
                        "or only the matched text")
    parser.add_argument("path", help="file to change in place")
    parser.add_argument("old", help="text to find, matched with any spacing between its words")
    parser.add_argument("new", help="replacement")
    args = parser.parse_args()

    # Find exactly one matching line
    pattern = re.compile(r"\s*".join(re.escape(word) for word in args.old.split()))
    with open(args.path) as handle:
        lines = handle.read().split("\n")
    hits = [number for number, line in enumerate(lines) if pattern.search(line)]
    if len(hits) != 1:
        print(f"apply_fault: {len(hits)} lines of {args.path} hold the text, not one",
              file=sys.stderr)
        return 1

    # Replace the line or the text
    line = lines[hits[0]]
    if args.replace == "line":
        lines[hits[0]] = line[:len(line) - len(line.lstrip())] + args.new.strip()
    else:
        lines[hits[0]] = pattern.sub(lambda match: args.new.strip(), line, count=1)
    with open(args.path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
