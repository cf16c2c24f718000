#!/usr/bin/env python3
"""Replace one line of a copied source file: apply.py FILE LINE OLD NEW."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]) - 1, sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')

# Use the recorded line, or the one place the old text has moved to
if not (0 <= number < len(lines) and lines[number] == old):
    places = [index for index, text in enumerate(lines) if text == old]
    if len(places) != 1:
        sys.exit(1)
    number = places[0]
lines[number] = new
open(path, 'w').write('\n'.join(lines))
