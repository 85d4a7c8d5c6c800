#!/usr/bin/env python3
"""Vectors of the top-level AGC, time-mark, overrun, interrupt and reset tests"""


def main(out_dir, name):
    print(f"gen_obs: test {name} needs no vectors")
    return 0
