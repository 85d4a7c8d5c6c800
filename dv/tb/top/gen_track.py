#!/usr/bin/env python3
"""Vectors of the top-level tracking tests"""


def main(out_dir, name):
    print(f"gen_track: test {name} needs no vectors")
    return 0
