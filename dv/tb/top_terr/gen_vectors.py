#!/usr/bin/env python3
"""Terrestrial-build vectors, the same cases as the high-dynamic build"""

import os
import runpy
import sys

sys.argv[0] = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top", "gen_vectors.py")
sys.argv.append("--terrestrial")
runpy.run_path(sys.argv[0], run_name="__main__")
