"""Command line of the generators that write a constant table package into rtl/pkg."""

import argparse
import pathlib

PACKAGE_FOLDER = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg"


def run(description, file_name, generator, render, checks=None):
    """Write the package, or with --check fail when the file differs. checks, when given, returns the
    broken properties of the tables, and any of them stops the run before the file is written or compared."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", type=pathlib.Path, default=PACKAGE_FOLDER / file_name)
    parser.add_argument("--check", action="store_true", help="fail if the file differs instead of writing it")
    args = parser.parse_args()

    if checks is not None:
        broken = checks()
        for message in broken:
            print(message)
        if broken:
            return 1

    text = render()
    if args.check:
        current = args.out.read_text() if args.out.exists() else ""
        if current != text:
            print(f"{args.out} is out of date; run {generator}")
            return 1
        print(f"{args.out} is up to date")
        return 0
    args.out.write_text(text)
    print(f"wrote {args.out}")
    return 0
