#!/usr/bin/env python3
"""Flatten a nested file list, optionally swapping in the files of an overlay folder."""
import argparse
import os
import sys


def flatten(path, out, seen):
    if path in seen:
        sys.exit(f"flatten_f: {path} is listed twice")
    seen.add(path)
    try:
        text = open(path).read()
    except OSError as err:
        sys.exit(f"flatten_f: {err}")
    words = []
    for line in text.splitlines():
        words += line.split("//")[0].split("#")[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            flatten(nested, out, seen)
            index += 2
            continue
        out.append(word)
        index += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("filelist")
    parser.add_argument("--overlay", help="folder whose files replace listed files of the same name")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    words = []
    flatten(args.filelist, words, set())

    if args.overlay:
        overlay = sorted(f for f in os.listdir(args.overlay) if f.endswith(".v"))
        replaced = set()
        for position, word in enumerate(words):
            name = os.path.basename(word)
            if not word.startswith(("+", "-")) and name in overlay:
                words[position] = os.path.join(args.overlay, name)
                replaced.add(name)
        first_source = next(i for i, w in enumerate(words) if not w.startswith(("+", "-")))
        extra = [os.path.join(args.overlay, f) for f in overlay if f not in replaced]
        words[first_source:first_source] = extra
        # The overlay's own include files are found in its folder
        words.insert(0, f"+incdir+{args.overlay}")

    for word in words:
        if not word.startswith(("+", "-")) and not os.path.isfile(word):
            sys.exit(f"flatten_f: missing file {word}")

    with open(args.output, "w") as handle:
        handle.write("\n".join(words) + "\n")


if __name__ == "__main__":
    main()
