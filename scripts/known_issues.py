#!/usr/bin/env python3
"""Read the known-issues list: one failing test or mutant per line, its name and then its reason"""

import re
import sys

RATE_FIELD = "rate:"
CHECK_NAME = re.compile(r"[a-z][a-z0-9_]*")


class KnownIssuesError(Exception):
    pass


def split_rate_checks(reason):
    """Split a leading rate:check[,check] field off a reason, and return the checks and the rest"""
    if not reason.startswith(RATE_FIELD):
        return [], reason
    field, _, rest = reason.partition(" ")
    checks = field[len(RATE_FIELD):].split(",")
    if not all(CHECK_NAME.fullmatch(check) for check in checks) or not rest.strip():
        raise ValueError(f"expected rate:check[,check] and then the reason, found {field}")
    return checks, rest.strip()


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

        # Reject a malformed rate field here, so that no stage reads it as part of a reason
        try:
            split_rate_checks(reason)
        except ValueError as error:
            raise KnownIssuesError(f"{path}:{number}: {error}")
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

    # Print the listed names among those asked for, or every entry, each with its rate checks
    # or a dash, because a shell read merges adjacent tabs
    names = sys.argv[2:] or list(issues)
    for name in names:
        if name in issues:
            checks, reason = split_rate_checks(issues[name])
            print(f"{name}\t{' '.join(checks) or '-'}\t{reason}")


if __name__ == "__main__":
    main()
