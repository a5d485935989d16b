#!/usr/bin/env python3
# Build keys of the tests
import hashlib
import sys

# Read "name top files coverage" lines and print name=key for each
with open(sys.argv[1], encoding="utf-8") as specs:
    for line in specs:
        line = line.rstrip("\n").lstrip(" ")
        if not line:
            continue
        name, _, spec = line.partition(" ")
        print(f"{name}={hashlib.md5(spec.encode()).hexdigest()[:16]}")
