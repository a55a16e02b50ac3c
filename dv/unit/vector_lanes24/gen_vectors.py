#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Vector unit stimulus at 24 lanes
# ============================================================================
"""Runs the vector test's generator for a unit of 24 lanes."""

import os
import runpy
import sys

LANES = 24

if __name__ == "__main__":
    sys.argv += ["--lanes", str(LANES)]
    runpy.run_path(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "vector",
                                "gen_vectors.py"), run_name="__main__")
