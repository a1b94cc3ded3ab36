#!/usr/bin/env python3
"""Read the known-issues list: one failing test or mutant per line, its name and then its reason"""

import sys


class KnownIssuesError(Exception):
    pass


def read_known_issues(path):
    issues = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise KnownIssuesError(f"{path} cannot be read: {error.strerror}")
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue

        # A name alone, an indented line or a repeated name is an error, never skipped
        words = line.split(None, 1)
        if line[0].isspace() or len(words) < 2:
            raise KnownIssuesError(f"{path}:{number}: expected a name and its reason")
        name, reason = words[0], words[1].strip()
        if name in issues:
            raise KnownIssuesError(f"{path}:{number}: {name} is listed twice")
        issues[name] = reason
    return issues


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: known_issues.py FILE [NAME...]")
    try:
        issues = read_known_issues(sys.argv[1])
    except KnownIssuesError as error:
        print(f"known issues: {error}", file=sys.stderr)
        sys.exit(2)

    # Print the listed names among those asked for, or every entry
    names = sys.argv[2:] or list(issues)
    for name in names:
        if name in issues:
            print(f"{name}\t{issues[name]}")


if __name__ == "__main__":
    main()
