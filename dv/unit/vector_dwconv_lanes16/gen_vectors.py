#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# DWCONV stimulus at sixteen lanes
# ============================================================================
"""Runs the vector_dwconv test's generator for a unit of 16 lanes."""

import os
import runpy
import sys

LANES = 16

if __name__ == "__main__":
    sys.argv += ["--lanes", str(LANES)]
    runpy.run_path(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "vector_dwconv",
                                "gen_vectors.py"), run_name="__main__")
