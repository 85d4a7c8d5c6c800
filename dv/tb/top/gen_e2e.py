#!/usr/bin/env python3
"""Vectors of the top-level end-to-end acquisition tests"""


def main(out_dir, name):
    print(f"gen_e2e: test {name} needs no vectors")
    return 0
