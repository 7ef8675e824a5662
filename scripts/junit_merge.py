#!/usr/bin/env python3
"""Append the test suites of further JUnit XML files to the first one."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree


def suites(path):
    root = ElementTree.parse(path).getroot()
    return [root] if root.tag == "testsuite" else list(root)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", help="JUnit file that receives every suite")
    parser.add_argument("others", nargs="+", help="JUnit files whose suites are appended")
    args = parser.parse_args(argv)

    # every file is read before the target is written, so a missing one leaves it unchanged
    merged = ElementTree.Element("testsuites")
    try:
        for path in [args.target] + args.others:
            merged.extend(suites(path))
    except (OSError, ElementTree.ParseError) as error:
        print(f"junit_merge: {error}", file=sys.stderr)
        return 1
    ElementTree.ElementTree(merged).write(args.target, encoding="utf-8", xml_declaration=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
