"""Run every model self-test"""

import sys

from . import cacq, facq, fe, fft, lane, rsmp, siggen, stats

# run the cheap tests first
for module in (siggen, fe, rsmp, fft, stats, cacq, facq, lane):
    print(f"== {module.__name__}")
    module.self_test()
print("model self-tests passed")
sys.exit(0)
